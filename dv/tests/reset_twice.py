from dv.tests.common import sim_lines
from dv.tests.reset_mid_write import dump_problems, guarded_program, reset_case, restart_problems

AGAIN = (3, 1, 2)  # cycles from the release to the second reset, by seed
OFFSETS = (60, 90, 30, 75)  # percent of the period after that edge, by seed


def build(params, seed=1):
    prog = guarded_program(params)
    again = AGAIN[(seed - 1) % len(AGAIN)]

    def sim_check(case_dir, result, params):
        problems = dump_problems(case_dir, params)
        if not sim_lines(case_dir, f'tb: reset again {again} cycles after its release'):
            problems.append(f'rst_ni was not asserted again {again} cycles after its release')

        # A start between the two resets is allowed, the last one must follow the second.
        return problems + restart_problems(case_dir, prog.labels, (2, 3), 'twice or three times')

    return reset_case(prog, seed, OFFSETS, sim_check, f'+reset_again={again}',
                      f'+reset_again_offset={OFFSETS[seed % len(OFFSETS)]}')
