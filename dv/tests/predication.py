from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, vector_fill


def build(params):
    prog = program(params)
    const(prog, 1, 10)
    const(prog, 2, 20)
    const(prog, 10, 0x100)
    emit(prog, isa.cmp(1, 1, 2, 'lt'))   # p1 = 1
    emit(prog, isa.cmp(2, 1, 2, 'gt'))   # p2 = 0

    # guards on every class of scalar op, passing and failing
    for pred in (1, 2):
        emit(prog, isa.add(3, 1, 2, g=('p', pred)))
        emit(prog, isa.addi(4, 1, 7, g=('!p', pred)))
        emit(prog, isa.cmpi(5, 1, 10, 'eq', g=('p', pred)))
        emit(prog, isa.st(1, 10, pred, size=2, g=('p', pred)))
        emit(prog, isa.ld(6, 10, 1, size=2, g=('!p', pred)))
        nops(prog, 2)
        emit(prog, isa.mvc_to('ier', 1, g=('p', pred)))

    # complementary guards write one register in one packet
    emit(prog, isa.add(7, 1, 1, g=('p', 1)), isa.st(2, 10, 4, g=('!p', 1)))
    emit(prog, isa.sub(7, 1, 2, g=('p', 2)))
    if params['n_salu'] > 1:
        emit(prog, isa.movk(9, 1, g=('p', 1)), isa.movk(9, 2, g=('!p', 1)))
        emit(prog, isa.movk(9, 3, g=('p', 2)), isa.movk(9, 4, g=('!p', 2)))
    emit(prog, isa.movk(11, 5, g=('p', 1)), isa.ld(11, 10, 0, g=('!p', 1)))
    emit(prog, isa.movk(12, 5, g=('!p', 1)), isa.ld(12, 10, 0, g=('p', 1)))
    nops(prog, 3)

    # a guarded vector op stays in its vector packet as a no-op
    emit(prog, isa.sync(0, m=True))
    emit(prog, isa.vbcst(1, 1, 'i32'))
    emit(prog, isa.vbcst(2, 2, 'i32', g=('p', 2)), isa.vld(2, 10, 0, g=('!p', 2)))
    emit(prog, isa.vbcst(3, 2, 'i32', g=('!p', 2)), isa.vld(3, 10, 0, g=('p', 2)))
    const(prog, 14, 0x400)
    step = params['vlen'] // 32
    emit(prog, isa.vst(1, 14, step, e=2, pi=True, g=('p', 1)))
    vector_fill(prog, 3)
    emit(prog, isa.vst(2, 14, step, e=2, pi=True))
    emit(prog, isa.vst(3, 14, step, e=2, pi=True))
    nops(prog, 2)
    finish(prog)
    return Case(prog)
