from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    loop_pairs, nops, program, rewrite_count_problems, zero_backedge_arg
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP

BODY = 10
COUNT = 8
LANDING = 5
PATCHED = (4, 5)
PASS_REG = 24
# pass test of the branch in packet 0: taken in the second pass only, in every pass, in none
MODES = {'once': (1, 'eq'), 'always': (0, 'ge'), 'never': (-1, 'eq')}


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    rewrites = []

    # The first pass runs straight and records packets 0 to 9. The DMA
    # writes the lines of packets 4 and 5 during it. From the second pass on,
    # a branch in packet 0 can skip packet 4, so packet 5 is reached at slot
    # 4, which holds packet 4. A packet reached at another slot than its own
    # comes from fetch, and after the branch, a redirect, it runs the new
    # words. A packet reached at its own slot replays its recorded words.
    for mode, (value, cond) in MODES.items():
        for seen in (1, 2):
            name = f'slot_{mode}_{seen}'
            emit(prog, isa.movk(PASS_REG, 0))
            emit(prog, isa.cmpi(1, PASS_REG, value, cond))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.b(f'{name}_{LANDING}', g=('p', 1)))
                elif k in PATCHED:
                    emit(prog, isa.addi(20, 20, NEW_STEP + k))
                    olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP + k)))
                elif k == BODY - 2:
                    emit(prog, isa.addi(PASS_REG, PASS_REG, 1))
                elif k == BODY - 1:
                    emit(prog, isa.cmpi(1, PASS_REG, value, cond))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(9, 9, 1))
            low = prog.labels[f'{name}_{PATCHED[0]}'] // line * line
            high = (prog.labels[f'{name}_{PATCHED[-1]}'] // line + 1) * line
            rewrites.append((f'{name}_1', seen, low, high - low))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels[trigger], seen, low, size)
                               for trigger, seen, low, size in rewrites)

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites))

    return Case(prog, sim_check=sim_check,
                plusargs=[old, rewrite, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace'])
