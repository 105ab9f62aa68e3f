from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program, vector_fill


def build(params):
    prog = program(params)
    load_vectors(prog, params, 30, 0x2000, (1, 2, 3))
    const(prog, 5, 0xFFFF8000)
    const(prog, 6, 3)

    # every multiply form, overwrite then accumulate, back to back on one accumulator
    emit(prog, isa.vmac(0, 1, 2, ow=True))
    emit(prog, isa.vmac(0, 2, 3))
    emit(prog, isa.vmacs(1, 1, 5, ow=True))
    emit(prog, isa.vmacs(1, 3, 6))
    emit(prog, isa.vmacb(2, 1, 2, 6, ow=True))
    emit(prog, isa.vmacb(2, 3, 1, 5))
    emit(prog, isa.vdot8(3, 1, 2, ow=True))
    emit(prog, isa.vdot8(3, 2, 3))
    emit(prog, isa.vcmul(4, 1, 2, ow=True))
    emit(prog, isa.vcmul(4, 2, 3, cj=True))

    # a long sum that wraps the 48-bit lanes
    for k in range(6):
        emit(prog, isa.vmacs(5, 1, 5, ow=(k == 0)))

    # move-out with every rounding and saturation, and clear
    for rnd in range(4):
        emit(prog, isa.vmova(4 + rnd, 0, 3, rnd, False, False))
        emit(prog, isa.vmova(8 + rnd, 5, 17, rnd, True, False))
    emit(prog, isa.vmova(12, 1, 0, 0, False, True))
    emit(prog, isa.vmacs(1, 2, 6))
    emit(prog, isa.vmova(13, 1, 0, 0, True, False))

    # raw slices out and in
    for slice_ in range(3):
        emit(prog, isa.vaccr(0, 4 + slice_, 2, slice_))
    vector_fill(prog, 3)
    emit(prog, isa.vmac(6, 1, 2, ow=True))
    for slice_ in range(3):
        emit(prog, isa.vaccr(1, 1 + slice_, 6, slice_))
    emit(prog, isa.vmova(9, 6, 0, 0, False, False))
    vector_fill(prog, 4)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
