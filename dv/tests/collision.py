from dv.model import isa
from dv.tests.common import Case, const, emit, expect_fault, finish, nops, program, skipping_handler


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    const(prog, 10, 0x300)
    emit(prog, isa.cmpi(1, 0, 0, 'eq'))  # p1 = 1

    # scalar register
    if params['n_salu'] > 1:
        expect_fault(prog, [isa.movk(3, 1), isa.movk(3, 2)], 'after_salu')
    expect_fault(prog, [isa.movk(4, 1), isa.ld(4, 10, 0)], 'after_load')
    expect_fault(prog, [isa.movk(5, 1), isa.mvc_from(5, 'ier')], 'after_mvc')
    expect_fault(prog, [isa.addi(10, 10, 4), isa.ld(6, 10, 1, pi=True)], 'after_postinc')
    expect_fault(prog, [isa.movk(10, 0x40), isa.vld(1, 10, 0, pi=True)], 'after_vector_postinc')

    # predicate, also through MVC to PRED
    expect_fault(prog, [isa.cmpi(2, 0, 0, 'eq'), isa.mvc_to('pred', 0)], 'after_pred')
    if params['n_salu'] > 1:
        expect_fault(prog, [isa.cmpi(2, 0, 0, 'eq'), isa.plog(2, 1, 1, 'and')], 'after_plog')

    # vector register
    expect_fault(prog, [isa.vbcst(2, 0, 'i32'), isa.vld(2, 10, 0)], 'after_vector')
    expect_fault(prog, [isa.vld(3, 10, 0), isa.vld(3, 10, 1)], 'after_two_loads')

    # the same pairs with one guard failing are legal
    emit(prog, isa.movk(4, 1, g=('p', 1)), isa.ld(4, 10, 0, g=('!p', 1)))
    emit(prog, isa.vbcst(2, 0, 'i32', g=('!p', 1)), isa.vld(2, 10, 0, g=('p', 1)))
    nops(prog, 4)
    finish(prog)
    return Case(prog)
