from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, pattern, program, vector_fill


def build(params):
    prog = program(params)
    vbytes = params['vlen'] // 8
    top = params['dtcm_bytes']
    prog.data(0x2000, pattern(4 * vbytes, 7))
    prog.data(top - vbytes, pattern(vbytes, 8))
    prog.data(0, pattern(vbytes, 9))
    const(prog, 10, 0x2000)
    const(prog, 11, 0x2003)
    const(prog, 12, top - 5)
    const(prog, 13, 0x4000)
    const(prog, 14, 6)
    const(prog, 15, -4)

    # loads aligned, unaligned, with every element size, post-increment and wrap
    emit(prog, isa.vld(1, 10, 0))
    emit(prog, isa.vld(2, 11, 1, e=1))
    emit(prog, isa.vld(3, 10, 3, e=2, pi=True))
    emit(prog, isa.vld(4, 12, 0), isa.vld(5, 11, -1))
    emit(prog, isa.vlds(6, 11, 14, 1))
    emit(prog, isa.vlds(7, 12, 15, 2))
    emit(prog, isa.vlds(8, 11, 0, 0))
    vector_fill(prog, 3)

    # stores of the same kinds, then masked stores
    emit(prog, isa.vst(1, 13, 0))
    emit(prog, isa.vst(2, 13, 1 + vbytes // 4, e=2))
    emit(prog, isa.vst(4, 12, 0))
    emit(prog, isa.vsts(5, 13, 14, 1))
    emit(prog, isa.vsts(6, 12, 15, 2))
    emit(prog, isa.vcmp(1, 1, 2, 'i8', 'lt'))
    vector_fill(prog, 1)
    emit(prog, isa.vstm(3, 13, 1, off=3, e=0))
    emit(prog, isa.vstm(7, 12, 1, off=-1, e=2, pi=True))

    # load after store in one packet sees the old bytes
    emit(prog, isa.vld(9, 13, 0), isa.vst(8, 13, 0))
    vector_fill(prog, 4)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
