from dv.model import isa
from dv.tests.common import Case, const, emit, expect_fault, finish, nops, program, \
    skipping_handler


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    prog.data(0x500, bytes([0x81, 0x7F, 0xFE, 0x80, 0x01, 0x80, 0xFF, 0xFF, 0x44, 0x33, 0x22, 0x11]))
    const(prog, 30, 0x500)
    const(prog, 31, 0x600)
    const(prog, 1, 0x89ABCDEF)

    # loads of every size, signed and zero-extended
    reg = 2
    for size, offsets in ((0, (0, 1, 3)), (1, (0, 1, 2)), (2, (0, 1, 2))):
        for off in offsets:
            emit(prog, isa.ld(reg, 30, off, size=size))
            emit(prog, isa.ld(reg + 1, 30, off, size=size, z=True))
            reg = 2 if reg >= 18 else reg + 2
    nops(prog, 2)

    # stores of every size, then read back
    for size in range(3):
        emit(prog, isa.st(1, 31, 3 - size, size=size))
        emit(prog, isa.st(1, 31, -1, size=size))
    emit(prog, isa.ld(20, 31, 0, size=2))
    nops(prog, 2)

    # post-increment of loads and stores, then a load at the new base
    emit(prog, isa.ld(21, 30, 4, size=1, pi=True))
    emit(prog, isa.st(1, 31, -4, size=0, pi=True))
    emit(prog, isa.ld(22, 30, 0, size=1, z=True))
    emit(prog, isa.st(1, 31, 0, size=2, pi=True))
    nops(prog, 2)

    # misaligned accesses raise the exception and write nothing
    emit(prog, isa.addi(12, 30, 1))
    expect_fault(prog, [isa.ld(23, 12, 0, size=1), isa.addi(24, 0, 1)], 'after_half')
    expect_fault(prog, [isa.st(1, 12, 0, size=2)], 'after_word')
    emit(prog, isa.addi(12, 30, 2))
    expect_fault(prog, [isa.ld(23, 12, 0, size=2, pi=True)], 'after_postinc')
    expect_fault(prog, [isa.st(1, 12, 0, size=1), isa.st(1, 12, 0, size=2)][1:], 'after_store')
    nops(prog, 2)
    finish(prog)
    return Case(prog)
