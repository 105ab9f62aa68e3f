from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program


def body(prog, params):
    """Scalar and vector stores and loads in a loop, at 0x2000 to 0x4000."""
    vbytes = params['vlen'] // 8
    load_vectors(prog, params, 30, 0x6000, (1, 2))
    const(prog, 10, 0x2000)
    const(prog, 11, 0x2400)
    emit(prog, isa.loopi(1, 'outer', 'end', 8))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.loopi(0, 'inner', 'end', 6))
    nops(prog, 2)
    prog.label('inner')
    emit(prog, isa.addi(1, 1, 3), isa.vst(1, 11, vbytes // 4, e=2, pi=True))
    emit(prog, isa.st(1, 10, 1, pi=True), isa.varith(3, 1, 2, 'i16', 1, 'add'))
    emit(prog, isa.ld(2, 10, -1))
    nops(prog, 2)
    prog.label('end')
    emit(prog, isa.add(3, 3, 2))
    nops(prog, 3)


def build(params):
    prog = program(params)
    body(prog, params)
    finish(prog)
    return Case(prog, traffic=(0x8000, 0x800), plusargs=['+dma_gap=10'])
