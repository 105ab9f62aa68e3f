from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program, vector_fill


def build(params):
    prog = program(params)
    load_vectors(prog, params, 30, 0x2000, (1,))
    const(prog, 5, 0x80017FFF)
    for fn in (0, 1):
        for saturate in (0, 1):
            emit(prog, isa.variths(2 + 2 * fn + saturate, 1, 5, 'c16', saturate, fn))
    vector_fill(prog, 2)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
