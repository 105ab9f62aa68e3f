from dv.tests.common import BOOT, Case, finish, pattern, program, sim_lines, trace
from dv.tests.reset_mid_write import GUARDS, TRAFFIC, body, guard_problems

AGAIN = (3, 1, 2)  # cycles from the release to the second reset, by seed
OFFSETS = (60, 90, 30, 75)  # percent of the period after that edge, by seed


def build(params, seed=1):
    prog = program(params)
    for base, size in GUARDS:
        prog.data(base, pattern(size, base))
    body(prog, params)
    finish(prog)
    again = AGAIN[(seed - 1) % len(AGAIN)]

    def sim_check(case_dir, result, params):
        from dv.run_tests import read_dump
        try:
            problems = guard_problems(read_dump(case_dir / 'dtcm_out.hex', params['dtcm_bytes']),
                                      'DTCM after the run')
        except (OSError, ValueError) as error:
            problems = [f'DTCM dump: {error}']
        if not sim_lines(case_dir, f'tb: reset again {again} cycles after its release'):
            problems.append(f'rst_ni was not asserted again {again} cycles after its release')

        # A start between the two resets is allowed, the last one must follow the second.
        commits = [pc for _, kind, _, pc in trace(case_dir) if kind == 'commit']
        starts = [index for index, pc in enumerate(commits) if pc == BOOT]
        if len(starts) not in (2, 3):
            problems.append(f'the program started {len(starts)} times, expected twice or three times')
        else:
            last = commits[starts[1] - 1]
            if not prog.labels['inner'] <= last <= prog.labels['end']:
                problems.append(f'the reset came after the packet at {last:08x}, outside the store loop')
        return problems

    return Case(prog, traffic=TRAFFIC,
                check=lambda dtcm, params: guard_problems(dtcm, 'model DTCM'),
                sim_check=sim_check,
                plusargs=['+commit_trace', f'+reset_at={40 + 23 * seed}',
                          f'+reset_offset={OFFSETS[(seed - 1) % len(OFFSETS)]}',
                          f'+reset_again={again}',
                          f'+reset_again_offset={OFFSETS[seed % len(OFFSETS)]}'])
