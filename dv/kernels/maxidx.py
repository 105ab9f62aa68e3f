import numpy as np

from dv.model import isa
from dv.kernels.common import INPUT_BASE, TAPS_BASE, Kernel, build_params, emit_tail, vreg_mask
from dv.kernels.schedule import Straight, rotations

LENGTH = 4096
SETS = 4
RESULT_BASE = 0x7000
ZERO = 0


# STIMULUS AND REFERENCE
def stimulus(seed):
    """Random int16 samples whose maximum appears three times, the first not in lane 0."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-32768, 32000, LENGTH, dtype=np.int64)
    x[:64] = -32768
    for position in (2777, 1237, 3905):
        x[position] = 32767
    return x.astype(np.int16)


def reference(x):
    index = int(np.argmax(x))
    return int(x[index]), index


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    vbytes = vlen // 8
    lanes = vlen // 16
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('maxidx', params, program)

    x = stimulus(seed)
    padded = np.zeros(LENGTH + SETS * lanes, dtype=np.int16)
    padded[:LENGTH] = x
    program.data(INPUT_BASE, padded, 2)
    program.data(TAPS_BASE, np.arange(lanes), 2)
    program.data(RESULT_BASE, bytes(4))

    # set u holds vectors 4k + u: samples X, running maxima M, their vector base index I
    xs, ms, indices = (0, 1, 2, 3), (4, 5, 6, 7), (8, 9, 10, 11)
    ramp, filler_v = 12, 15
    rx, rcount, rstep, rlow, rhigh, rout, rramp = 1, 2, 3, 4, 5, 6, 7
    roffset = (ZERO, 8, 9, 10)
    rotation_regs = [11 + n for n in range(len(rotations(vbytes, 2)))]
    rvalue, rindex = 20, 21
    step = vbytes // 4

    # constants, first vectors and initial state
    program.at(boot)
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(ZERO, 0), isa.movk(rx, INPUT_BASE), isa.movk(rramp, TAPS_BASE),
                 isa.movk(rcount, LENGTH // lanes // SETS), isa.movk(rstep, SETS * lanes),
                 isa.movk(rlow, -32768), isa.movk(rhigh, 32767), isa.movk(rout, RESULT_BASE))
    for u in range(1, SETS):
        straight.add(isa.movk(roffset[u], u * lanes))
    for register, shift in zip(rotation_regs, rotations(vbytes, 2)):
        straight.add(isa.movk(register, shift))
    straight.add(isa.vld(ramp, rramp, 0, e=2))
    for u in range(SETS):
        straight.add(isa.vld(xs[u], rx, step, e=2, pi=True), isa.vbcst(ms[u], rlow, 'i16'),
                     isa.vld(indices[u], rramp, 0, e=2))
    straight.add(isa.loop(0, 'body', 'body_end', rcount))
    straight.emit(program)

    # LOOP BODY
    # Compares, maxima and selects of the four sets go in turn, so every set has
    # the VALU latency behind it, and the ramp moves on once per iteration.
    program.label('outer')
    program.label('body')
    for u in range(SETS):
        program.emit(isa.packet([isa.vcmp(u, xs[u], ms[u], 'i16', 'gt')]))
    for u in range(SETS):
        program.emit(isa.packet([isa.varith(ms[u], ms[u], xs[u], 'i16', False, 'max'),
                                 isa.vld(xs[u], rx, step, e=2, pi=True)]))
    for u in range(SETS):
        program.emit(isa.packet([isa.vsel(indices[u], ramp, indices[u], u)]))
    program.label('body_end')
    program.emit(isa.packet([isa.variths(ramp, ramp, rstep, 'i16', False, 'add')]))

    # maximum into every lane
    top, other, window, big = 12, 13, 14, 0
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.varith(top, ms[0], ms[1], 'i16', False, 'max'),
                 isa.varith(other, ms[2], ms[3], 'i16', False, 'max'),
                 isa.vbcst(big, rhigh, 'i16'),
                 isa.varith(top, top, other, 'i16', False, 'max'))
    for register in rotation_regs:
        straight.add(isa.vwin(window, top, top, register),
                     isa.varith(top, top, window, 'i16', False, 'max'))

    # first index holding it
    for u in range(SETS):
        straight.add(isa.vcmp(u, ms[u], top, 'i16', 'eq'))
    for u in range(1, SETS):
        straight.add(isa.variths(xs[u], indices[u], roffset[u], 'i16', False, 'add'))
    for u in range(SETS):
        straight.add(isa.vsel(indices[u], xs[u] if u else indices[u], big, u))
    straight.add(isa.varith(indices[0], indices[0], indices[1], 'i16', False, 'min'),
                 isa.varith(indices[2], indices[2], indices[3], 'i16', False, 'min'),
                 isa.varith(indices[0], indices[0], indices[2], 'i16', False, 'min'))
    for register in rotation_regs:
        straight.add(isa.vwin(window, indices[0], indices[0], register),
                     isa.varith(indices[0], indices[0], window, 'i16', False, 'min'))
    straight.add(isa.sync(vreg_mask(top, indices[0])))
    straight.add(isa.vext(rvalue, top, ZERO, 'h'), isa.vext(rindex, indices[0], ZERO, 'h'))
    straight.add(isa.st(rvalue, rout, 0, size='h'), isa.st(rindex, rout, 1, size='h'))
    straight.emit(program)
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    value, index = reference(x)
    kernel.expect('max', RESULT_BASE, np.array([value, index], dtype=np.int16))
    kernel.x, kernel.expected = x, (value, index)
    return kernel
