from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program, vector_fill


def build(params):
    prog = program(params)
    load_vectors(prog, params, 30, 0x2000, (1, 2))
    const(prog, 5, 0x12345678)
    const(prog, 6, 3)
    const(prog, 10, 0x3000)

    # VEXT of every size after a SYNC naming the register
    emit(prog, isa.varith(3, 1, 2, 'i16', 0, 'add'))
    emit(prog, isa.vbcst(4, 5, 'i32'))
    emit(prog, isa.sync(1 << 3 | 1 << 4))
    for size in range(3):
        emit(prog, isa.vext(1 + 2 * size, 3, 6, size))
        emit(prog, isa.vext(2 + 2 * size, 4, 6, size, z=True))
    nops(prog, 2)

    # a vector store, SYNC with m, then scalar loads of the stored bytes
    emit(prog, isa.vst(3, 10, 0))
    emit(prog, isa.sync(0, m=True))
    emit(prog, isa.ld(11, 10, 1, size=2))
    emit(prog, isa.ld(12, 10, 3, size=1, z=True))

    # a scalar store, SYNC with m, then a vector load of it
    emit(prog, isa.st(5, 10, 0, size=2))
    emit(prog, isa.sync(0, m=True))
    emit(prog, isa.vld(5, 10, 0))
    emit(prog, isa.sync(1 << 5), isa.vbcst(6, 5, 'i8'))
    emit(prog, isa.vext(13, 5, 0, 2))
    vector_fill(prog, 2)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
