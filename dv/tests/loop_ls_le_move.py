from dv.model import isa
from dv.tests.common import Case, emit, finish, line_bytes, nops, program, \
    steady_loop_check, zero_backedge_arg

COUNT = 60
BODY = 12
# packets of the moves to LS0 and LE0, at least 7 and 3 packets before the end
ORDERS = {'ls_first': (4, 8), 'le_first': (4, 0)}


def build(params):
    prog = program(params)
    line = line_bytes(params)
    pairs = []

    # LOOP0 moves LS0 and LE0 to their own values in every pass, in either order.
    for order, (ls_at, le_at) in ORDERS.items():
        for pad in range(4):
            name = f'{order}_{pad}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(5, labels[f'{name}_{BODY - 1}']), f'movk {name} le'))
            emit(prog, isa.movk(23, COUNT))
            while prog.addr % line != 4 * pad:
                emit(prog, isa.nop())
            emit(prog, isa.loop(0, f'{name}_0', f'{name}_{BODY - 1}', 23))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == ls_at:
                    emit(prog, isa.mvc_to('ls0', 2))
                elif k == le_at:
                    emit(prog, isa.mvc_to('le0', 5))
                else:
                    emit(prog, isa.addi(6 + k % 4, 6 + k % 4, 1))
            emit(prog, isa.nop())
            pairs.append((f'{name}_{BODY - 1}', f'{name}_0'))
    finish(prog)

    labels = prog.labels
    addresses = [(labels[end], labels[start]) for end, start in pairs]
    bodies = [(start[:-2], {labels[f'{start[:-2]}_{k}']: k for k in range(BODY)})
              for _, start in pairs]
    return Case(prog, sim_check=steady_loop_check(addresses, bodies, COUNT - 1),
                plusargs=[zero_backedge_arg(addresses), '+commit_trace'])
