from dv.model import isa
from dv.tests.common import align, emit, finish, itcm_rewrite_arg, line_bytes, loop_pairs, nops, \
    program
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP, RUN_REG, written_case

HEAD, INNER, TAIL = 5, 6, 3   # outer packets before the inner start, inner body, outer tail
OUTER_COUNT, INNER_COUNT = 3, 4
PATCHED = (0, 3, INNER - 1)
# (inner body packet, its commit) that starts the write: the first, second and last inner
# pass of the first outer pass, and the first inner pass of the second outer pass
TRIGGERS = ((1, 1), (1, 2), (2, INNER_COUNT), (2, INNER_COUNT + 1))


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    rewrites = []
    blocks = []

    # LOOP1 holds LOOP0 in its body. The DMA writes a line of the inner body
    # while the inner loop runs. Recorded packets stay in the live outer
    # body, so the inner setup of each outer pass does not release them and
    # every later pass must replay the copy it recorded. The nest then runs
    # again after a branch that follows the write, and must run the new
    # words throughout.
    for trigger, seen in TRIGGERS:
        for patched in PATCHED:
            name = f'nest_{trigger}_{seen}_{patched}'
            emit(prog, isa.movk(RUN_REG, 0))
            align(prog)
            prog.label(f'{name}_setup')
            emit(prog, isa.loopi(1, f'{name}_o0', f'{name}_t{TAIL - 1}', OUTER_COUNT))
            nops(prog, 2)
            for k in range(HEAD):
                prog.label(f'{name}_o{k}')
                if k == HEAD - 3:
                    emit(prog, isa.loopi(0, f'{name}_i0', f'{name}_i{INNER - 1}', INNER_COUNT))
                else:
                    emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            for k in range(INNER):
                prog.label(f'{name}_i{k}')
                if k == patched:
                    emit(prog, isa.addi(20, 20, NEW_STEP + k))
                    olds.append((f'{name}_i{k}', isa.addi(20, 20, OLD_STEP + k)))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            for k in range(TAIL):
                prog.label(f'{name}_t{k}')
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            emit(prog, isa.addi(RUN_REG, RUN_REG, 1))
            emit(prog, isa.cmpi(4, RUN_REG, 2, 'eq'))
            emit(prog, isa.b(f'{name}_done', g=('p', 4)))
            nops(prog, 3)
            for _ in range(40):
                emit(prog, isa.nop())
            prog.label(f'{name}_back')
            emit(prog, isa.b(f'{name}_setup'))
            nops(prog, 3)
            prog.label(f'{name}_done')
            emit(prog, isa.addi(9, 9, 1))
            rewrites.append((f'{name}_i{trigger}', seen, f'{name}_i{patched}'))
            blocks.append((name, f'{name}_back'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], seen, labels[target] // line * line, line)
                               for trigger, seen, target in rewrites)
    return written_case(prog, olds, rewrite, loop_pairs(prog, params), blocks)
