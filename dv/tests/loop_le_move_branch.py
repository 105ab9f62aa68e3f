from dv.model import isa
from dv.tests.common import Case, align, emit, finish, nops, program, zero_backedge_arg

BODY = 16
COUNT = 6
# loop, packet of the branch, packet it lands on, packet that becomes the end
SHAPES = [(0, 2, 6, 11), (0, 3, 8, 12), (0, 4, 9, 13), (1, 3, 7, 11), (1, 2, 9, 13)]
MOVE_PASS = 2


def build(params):
    prog = program(params)
    pairs = []

    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))

    # In the second pass a branch inside the body lands further on, and the
    # packet it lands on moves LE to an earlier packet. The passes after it
    # end on the new end, and the loop falls through from there. Every
    # back-edge, to the first end and to the moved one, and the exit from
    # the moved end must take no cycle.
    for n, branch, land, end in SHAPES:
        for pad in (0, 1, 3):
            name = f'move{n}_{branch}_{land}_{end}_{pad}'
            emit(prog, isa.movk(24, 0))
            emit(prog, isa.Ref(lambda address, labels, name=name, end=end:
                               isa.movk(25, labels[f'{name}_{end}']), f'movk {name}'))
            align(prog)
            nops(prog, pad)
            emit(prog, isa.loopi(n, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.addi(24, 24, 1))
                elif k == 1:
                    emit(prog, isa.cmpi(3, 24, MOVE_PASS, 'eq'))
                elif k == branch:
                    emit(prog, isa.b(f'{name}_{land}', g=('p', 3)))
                elif k == land:
                    emit(prog, isa.mvc_to(f'le{n}', 25, g=('p', 3)),
                         isa.addi(5 + k % 4, 5 + k % 4, 1))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(9, 9, 1))
            pairs += [(f'{name}_{BODY - 1}', f'{name}_0'), (f'{name}_{end}', f'{name}_0'),
                      (f'{name}_{end}', f'{name}_{end + 1}')]
    finish(prog)

    labels = prog.labels
    backedges = zero_backedge_arg([(labels[end], labels[start]) for end, start in pairs])
    return Case(prog, plusargs=[backedges])
