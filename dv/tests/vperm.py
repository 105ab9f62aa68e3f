from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program, vector_fill


def build(params):
    prog = program(params)
    load_vectors(prog, params, 30, 0x2000, (1, 2, 3))
    const(prog, 5, 0x8081F00F)
    const(prog, 6, 5)
    const(prog, 7, 0x7FF)

    # lane predicates from compares, then every permute op
    emit(prog, isa.vcmp(1, 1, 2, 'i8', 'lt'))
    emit(prog, isa.vcmp(2, 1, 2, 'i16', 'ge'))
    vector_fill(prog, 1)
    emit(prog, isa.vsel(4, 1, 2, 1))
    emit(prog, isa.vsel(5, 2, 1, 2))
    for t in range(4):
        emit(prog, isa.vbcst(6, 5, t))
    for t in range(3):
        emit(prog, isa.vshuf(7, 1, 3, t))
    for rs in (0, 6, 7):
        emit(prog, isa.vwin(8, 1, 2, rs))
    emit(prog, isa.vlpmov(0, 9, 1))
    emit(prog, isa.vlpmov(1, 3, 3))
    vector_fill(prog, 1)
    for fn in range(6):
        emit(prog, isa.vlplog(4, 1 if fn != 3 else 3, 0 if fn in (4, 5) else 2, fn))
    vector_fill(prog, 1)
    emit(prog, isa.vsel(10, 1, 2, 4))
    vector_fill(prog, 2)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
