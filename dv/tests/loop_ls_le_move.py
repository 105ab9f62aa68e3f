from dv.model import isa
from dv.tests.common import emit, finish, padded_loop, program, steady_case

COUNT = 60
BODY = 12
# packets of the moves to LS0 and LE0, at least 7 and 3 packets before the end
ORDERS = {'ls_first': (4, 8), 'le_first': (4, 0)}


def build(params):
    prog = program(params)
    pairs = []
    bodies = []

    # LOOP0 moves LS0 and LE0 to their own values in every pass, in either order.
    for order, (ls_at, le_at) in ORDERS.items():
        for pad in range(4):
            name = f'{order}_{pad}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(5, labels[f'{name}_{BODY - 1}']), f'movk {name} le'))
            emit(prog, isa.movk(23, COUNT))
            packets = [[isa.addi(6 + k % 4, 6 + k % 4, 1)] for k in range(BODY)]
            packets[ls_at] = [isa.mvc_to('ls0', 2)]
            packets[le_at] = [isa.mvc_to('le0', 5)]
            padded_loop(prog, params, 0, name, 23, pad, packets)
            emit(prog, isa.nop())
            pairs.append((f'{name}_{BODY - 1}', f'{name}_0'))
            bodies.append((name, BODY))
    finish(prog)
    return steady_case(prog, pairs, bodies, COUNT - 1)
