from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, vector_fill


def build(params):
    prog = program(params)
    two = params['n_salu'] > 1
    const(prog, 1, 3)
    const(prog, 2, 4)
    const(prog, 10, 0x200)
    const(prog, 13, 0x240)
    emit(prog, isa.cmpi(1, 1, 3, 'eq'))  # p1 = 1
    emit(prog, isa.cmpi(2, 1, 0, 'eq'))  # p2 = 0

    # .new guard on the predicate written in the same packet
    emit(prog, isa.cmp(3, 1, 2, 'lt'), isa.st(1, 10, 0, g=('p.new', 3)))
    emit(prog, isa.cmp(3, 1, 2, 'gt'), isa.st(2, 10, 1, g=('p.new', 3)),
         isa.vbcst(4, 1, 'i32', g=('!p.new', 3)))
    if two:
        emit(prog, isa.cmp(4, 1, 2, 'lt'), isa.addi(4, 1, 1, g=('p.new', 4)))

    # .new data of ST and the scalar operand of vector ops
    emit(prog, isa.addi(6, 1, 100), isa.st(6, 10, 2, n=True))
    emit(prog, isa.addi(7, 2, 50), isa.vbcst(1, 7, 'i16', n=True))

    # producer predicated off: .new reads the value at packet start
    emit(prog, isa.addi(6, 1, 7, g=('p', 2)), isa.st(6, 10, 3, n=True))
    emit(prog, isa.addi(7, 1, 9, g=('p', 2)), isa.vbcst(2, 7, 'i32', n=True))
    emit(prog, isa.cmpi(1, 1, 0, 'eq', g=('p', 2)), isa.st(1, 10, 4, g=('p.new', 1)))

    # complementary producers, one passes and supplies the value
    if two:
        emit(prog, isa.movk(9, 11, g=('p', 1)), isa.movk(9, 22, g=('!p', 1)),
             isa.st(9, 10, 5, n=True))
        emit(prog, isa.movk(9, 33, g=('p', 2)), isa.movk(9, 44, g=('!p', 2)),
             isa.vbcst(3, 9, 'i8', n=True))
    else:
        emit(prog, isa.movk(9, 11, g=('p', 1)), isa.st(9, 10, 5, n=True))
        emit(prog, isa.movk(9, 44, g=('!p', 1)), isa.vbcst(3, 9, 'i8', n=True))

    # .new register of BR, taken to the next packet in line
    prog.label('after_br')
    branch_target = isa.Ref(lambda address, labels: isa.movk(12, labels['landing']), 'movk')
    prog.emit(isa.packet([branch_target, isa.br(12, n=True)]))
    nops(prog, 3)
    prog.label('landing')
    vector_fill(prog, 1)
    step = params['vlen'] // 32
    for reg in (1, 2, 3, 4):
        emit(prog, isa.vst(reg, 13, step, e=2, pi=True))
    nops(prog, 2)
    finish(prog)
    return Case(prog)
