from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program

OPERANDS = [(0x7FFFFFFF, 1), (0x80000000, 0xFFFFFFFF), (0x1234ABCD, 0x00000023),
            (0xFFFF8001, 0x0000FFFF), (5, 5)]


def build(params):
    prog = program(params)

    for a, b in OPERANDS:
        const(prog, 1, a)
        const(prog, 2, b)

        # every ALU function, then every compare, each into its own register
        for fn in range(15):
            emit(prog, isa.alu(3 + fn, 1, 0 if fn == 14 else 2, fn))
        for cond in range(8):
            emit(prog, isa.cmp(cond, 1, 2, cond))
        for cond in range(8):
            emit(prog, isa.cmpi(cond, 1, -3 if cond % 2 else 35, cond))

        # predicate functions
        for fn in range(6):
            pb = 0 if fn in (4, 5) else 3
            emit(prog, isa.plog(fn, 2 + fn % 3, pb, fn))

        # immediates
        emit(prog, isa.addi(20, 1, -256))
        emit(prog, isa.addi(21, 2, 255))
        emit(prog, isa.andi(22, 1, -2))
        emit(prog, isa.andi(23, 2, 0x7F))
        for kind in range(3):
            emit(prog, isa.shi(24 + kind, 1, kind, 31 if kind else 4))
        emit(prog, isa.shi(27, 2, 2, 0))
        emit(prog, isa.movk(28, -1))
        emit(prog, isa.mvkh(28, 0x8001))

    # MOVK and MVKH in one packet, MVKH keeping the old low half
    const(prog, 5, 0xCAFE)
    if params['n_salu'] > 1:
        emit(prog, isa.movk(6, 0x1111), isa.mvkh(5, 0xBEEF))
    nops(prog, 1)
    finish(prog)
    return Case(prog)
