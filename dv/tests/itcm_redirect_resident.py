from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, \
    line_bytes, nops, program, rewrite_count_problems
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP

POLLS = (2, 3, 4, 6, 40)     # passes of the poll, the last long after the write response
COUNT_REG, TARGET_REG = 26, 27


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops = line // 4
    olds = []
    rewrites = []

    # A poll built from branches, with no hardware loop, keeps its own line
    # and the next one in the fetch buffer. The DMA writes the line that
    # holds the overlay entry X while the poll runs, and the poll leaves by
    # a taken B or BR to X. The branch is a redirect, so when it commits
    # after the write response X must run the new words, although its line
    # was read before the write. X sits in the poll's own line or in the
    # next one, and the short polls put the write around the last read of
    # the line.
    for kind in ('b', 'br'):
        for polls in POLLS:
            for place in ('same', 'next'):
                name = f'poll_{kind}_{polls}_{place}'
                emit(prog, isa.movk(COUNT_REG, polls))
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(TARGET_REG, labels[f'{name}_x']), f'movk {name}'))
                align(prog)
                prog.label(f'{name}_trigger')
                emit(prog, isa.nop())
                prog.label(f'{name}_poll')
                emit(prog, isa.addi(COUNT_REG, COUNT_REG, -1))
                emit(prog, isa.cmpi(1, COUNT_REG, 0, 'eq'))
                if kind == 'b':
                    emit(prog, isa.b(f'{name}_x', g=('p', 1)))
                else:
                    emit(prog, isa.br(TARGET_REG, g=('p', 1)))
                nops(prog, 3)
                emit(prog, isa.b(f'{name}_poll'))
                nops(prog, 3)
                if place == 'next':
                    align(prog)
                prog.label(f'{name}_x')
                emit(prog, isa.addi(20, 20, NEW_STEP))
                olds.append((f'{name}_x', isa.addi(20, 20, OLD_STEP)))
                prog.label(f'{name}_x1')
                emit(prog, isa.addi(21, 21, NEW_STEP))
                olds.append((f'{name}_x1', isa.addi(21, 21, OLD_STEP)))
                nops(prog, ops)
                rewrites.append((f'{name}_trigger', f'{name}_x'))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[x] // line * line, 2 * line)
                               for trigger, x in rewrites)

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites))

    return Case(prog, sim_check=sim_check, plusargs=[old, rewrite, '+commit_trace'])
