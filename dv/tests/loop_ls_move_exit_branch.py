from dv.model import isa
from dv.tests.common import Case, emit, finish, line_bytes, nops, program, \
    steady_loop_check, zero_backedge_arg

COUNT = 100
BODY = 12
MOVE = 4
EXIT = 10   # packet of the guarded branch out of the loop


def build(params):
    prog = program(params)
    line = line_bytes(params)
    pairs = []

    # LOOP0 moves LS0 to its own value in every pass. r25 counts the passes and
    # p2 is set only in the last, where the branch in p10 leaves the loop over
    # the end packet and skips the ADDI of r9.
    for pad in range(4):
        name = f'exit_{pad}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(2, labels[f'{name}_0']), f'movk {name}'))
        emit(prog, isa.movk(23, COUNT))
        emit(prog, isa.movk(25, 0))
        while prog.addr % line != 4 * pad:
            emit(prog, isa.nop())
        emit(prog, isa.loop(0, f'{name}_0', f'{name}_{BODY - 1}', 23))
        nops(prog, 2)
        for k in range(BODY):
            prog.label(f'{name}_{k}')
            if k == MOVE:
                emit(prog, isa.mvc_to('ls0', 2))
            elif k == 5:
                emit(prog, isa.addi(25, 25, 1))
            elif k == 7:
                emit(prog, isa.cmpi(2, 25, COUNT, 'eq'))
            elif k == EXIT:
                emit(prog, isa.b(f'{name}_target', g=('p', 2)))
            else:
                emit(prog, isa.nop())
        nops(prog, 2)
        emit(prog, isa.addi(9, 9, 1))
        prog.label(f'{name}_target')
        emit(prog, isa.nop())
        pairs.append((f'{name}_{BODY - 1}', f'{name}_0'))
    finish(prog)

    labels = prog.labels
    addresses = [(labels[end], labels[start]) for end, start in pairs]
    bodies = [(start[:-2], {labels[f'{start[:-2]}_{k}']: k for k in range(BODY)})
              for _, start in pairs]
    return Case(prog, sim_check=steady_loop_check(addresses, bodies, COUNT - 1),
                plusargs=[zero_backedge_arg(addresses), '+commit_trace'])
