from dv.model import isa
from dv.tests.common import emit, finish, nops, padded_loop, program, steady_case

COUNT = 100
BODY = 12
MOVE = 4
EXIT = 10   # packet of the guarded branch out of the loop


def build(params):
    prog = program(params)
    pairs = []
    bodies = []

    # LOOP0 moves LS0 to its own value in every pass. r25 counts the passes and
    # p2 is set only in the last, where the branch in p10 leaves the loop over
    # the end packet and skips the ADDI of r9.
    for pad in range(4):
        name = f'exit_{pad}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(2, labels[f'{name}_0']), f'movk {name}'))
        emit(prog, isa.movk(23, COUNT))
        emit(prog, isa.movk(25, 0))
        packets = [[isa.nop()] for _ in range(BODY)]
        packets[MOVE] = [isa.mvc_to('ls0', 2)]
        packets[5] = [isa.addi(25, 25, 1)]
        packets[7] = [isa.cmpi(2, 25, COUNT, 'eq')]
        packets[EXIT] = [isa.b(f'{name}_target', g=('p', 2))]
        padded_loop(prog, params, 0, name, 23, pad, packets)
        nops(prog, 2)
        emit(prog, isa.addi(9, 9, 1))
        prog.label(f'{name}_target')
        emit(prog, isa.nop())
        pairs.append((f'{name}_{BODY - 1}', f'{name}_0'))
        bodies.append((name, BODY))
    finish(prog)
    return steady_case(prog, pairs, bodies, COUNT - 1)
