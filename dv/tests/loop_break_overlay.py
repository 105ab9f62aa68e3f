from dv.model import isa
from dv.tests.common import align, emit, finish, itcm_rewrite_arg, line_bytes, loop_pairs, nops, \
    program
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP, RUN_REG, written_case

BODY = 6
COUNT = 50
LEAVE_PASS = 7
SECOND_COUNT = 4
PATCHED = (0, 3, BODY - 1)
PASS_REG = 24


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    rewrites = []
    blocks = []

    # A search body leaves LOOP0 by a branch in pass 7, with its count still
    # high. The program then retires the loop by writing LC0 to 0, or leaves
    # it live, has the DMA overlay the body and branches back to a new loop
    # over the same addresses, armed by the same setup or by moves. A loop whose
    # count was written to 0 releases its recorded packets, so with the move
    # every pass of the new loop must run the overlay. Without it the new
    # loop covers the recorded packets again and may replay them.
    for retire in (True, False):
        for arm in ('setup', 'moves'):
            for patched in PATCHED:
                name = f'break_{int(retire)}_{arm}_{patched}'
                emit(prog, isa.movk(RUN_REG, 0))
                emit(prog, isa.movk(PASS_REG, 0))
                emit(prog, isa.movk(22, 0))
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(21, labels[f'{name}_0']), f'movk {name}'))
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(23, labels[f'{name}_{BODY - 1}']), f'movk {name}'))
                emit(prog, isa.movk(19, SECOND_COUNT))
                align(prog)
                prog.label(f'{name}_setup')
                emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
                nops(prog, 2)
                for k in range(BODY):
                    prog.label(f'{name}_{k}')
                    if k == 0:
                        emit(prog, isa.addi(PASS_REG, PASS_REG, 1))
                    elif k == 1:
                        emit(prog, isa.cmpi(1, PASS_REG, LEAVE_PASS, 'eq'))
                    elif k == 2:
                        emit(prog, isa.b(f'{name}_left', g=('p', 1)))
                    elif k in patched_set(patched):
                        emit(prog, isa.addi(20, 20, NEW_STEP + k))
                        olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP + k)))
                    else:
                        emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
                emit(prog, isa.addi(RUN_REG, RUN_REG, 1))
                emit(prog, isa.b(f'{name}_done'))
                nops(prog, 3)

                prog.label(f'{name}_left')
                if retire:
                    emit(prog, isa.mvc_to('lc0', 22))
                prog.label(f'{name}_trigger')
                emit(prog, isa.movk(PASS_REG, 100))
                for _ in range(50):
                    emit(prog, isa.nop())
                if arm == 'setup':
                    prog.label(f'{name}_back')
                    emit(prog, isa.b(f'{name}_setup'))
                else:
                    emit(prog, isa.mvc_to('ls0', 21))
                    emit(prog, isa.mvc_to('le0', 23))
                    emit(prog, isa.mvc_to('lc0', 19))
                    prog.label(f'{name}_back')
                    emit(prog, isa.b(f'{name}_0'))
                nops(prog, 3)
                prog.label(f'{name}_done')
                emit(prog, isa.addi(9, 9, 1))
                low = prog.labels[f'{name}_0'] // line * line
                high = (prog.labels[f'{name}_{BODY - 1}'] // line + 1) * line
                rewrites.append((f'{name}_trigger', low, high - low))
                blocks.append((name, f'{name}_back'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], 1, low, size) for trigger, low, size in rewrites)
    return written_case(prog, olds, rewrite, loop_pairs(prog, params), blocks)


def patched_set(patched):
    return {patched} if patched > 2 else {3, BODY - 1}
