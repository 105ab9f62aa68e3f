from dv.model import isa
from dv.tests.common import align, emit, finish, itcm_rewrite_arg, line_bytes, loop_pairs, nops, \
    program
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP, RUN_REG, written_case

BODY = 6
COUNT = 12
AFTER = 6          # packets after the end packet, the first two patched
TRIGGERS = (1, 4, 9)   # pass whose first packet starts the write


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops = line // 4
    olds = []
    rewrites = []
    blocks = []
    exits = []

    # The DMA writes the line after the end packet while the loop runs. That
    # line lies in no live body, and no redirect comes between the write and
    # the exit, so the exit may run either copy of it. The end packet sits
    # last in its line, second to last or first, so that the first patched
    # packet starts the written lines or shares its line with the end. The
    # block then runs again after a branch that
    # follows the write, and the exit must run the new words. The exit takes
    # no cycle either time.
    for seen in TRIGGERS:
        for slot in (ops - 1, ops - 2, 0):
            pad = (slot - (BODY - 1)) % ops
            name = f'exit_{seen}_{slot}'
            emit(prog, isa.movk(RUN_REG, 0))
            align(prog)
            prog.label(f'{name}_setup')
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            align(prog)
            nops(prog, pad)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            for k in range(AFTER):
                prog.label(f'{name}_after{k}')
                if k < 2:
                    emit(prog, isa.addi(20, 20, NEW_STEP + k))
                    olds.append((f'{name}_after{k}', isa.addi(20, 20, OLD_STEP + k)))
                else:
                    emit(prog, isa.addi(10, 10, 1))
            emit(prog, isa.addi(RUN_REG, RUN_REG, 1))
            emit(prog, isa.cmpi(4, RUN_REG, 2, 'eq'))
            emit(prog, isa.b(f'{name}_done', g=('p', 4)))
            nops(prog, 3)
            for _ in range(30):
                emit(prog, isa.nop())
            prog.label(f'{name}_back')
            emit(prog, isa.b(f'{name}_setup'))
            nops(prog, 3)
            prog.label(f'{name}_done')
            emit(prog, isa.addi(9, 9, 1))
            low = prog.labels[f'{name}_after0'] // line * line
            rewrites.append((f'{name}_0', seen, low))
            blocks.append((name, f'{name}_back'))
            exits.append((f'{name}_{BODY - 1}', f'{name}_after0'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], seen, low, 2 * line)
                               for trigger, seen, low in rewrites)
    pairs = loop_pairs(prog, params) + [(labels[end], labels[after]) for end, after in exits]
    return written_case(prog, olds, rewrite, pairs, blocks)
