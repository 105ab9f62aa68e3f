from dv.model import isa
from dv.tests.common import Case, const, emit, expect_fault, finish, nops, program, \
    skipping_handler

BUS = 0x80000000
ERROR_BASE = 0x90000000


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    const(prog, 10, BUS + 0x100)
    const(prog, 11, ERROR_BASE + 0x40)
    const(prog, 1, 0xA5C3E1F0)

    # loads of the background, stores of every size, loads of what was stored
    for size in range(3):
        emit(prog, isa.ld(2 + size, 10, 1, size=size))
        emit(prog, isa.ld(5 + size, 10, 3, size=size, z=True))
    for size in range(3):
        emit(prog, isa.st(1, 10, 4 + size, size=size))
    emit(prog, isa.ld(8, 10, 4, size=2, pi=True))
    emit(prog, isa.ld(9, 10, 1, size=2))
    nops(prog, 2)

    # errors from the slave raise the bus error exception
    expect_fault(prog, [isa.ld(12, 11, 0, size=2)], 'after_load')
    expect_fault(prog, [isa.st(1, 11, 1, size=1)], 'after_store')
    nops(prog, 2)
    finish(prog)
    return Case(prog, axi_error=(ERROR_BASE, 0x1000, 2),
                plusargs=['+axi_gap=30', '+axi_latency=6'])
