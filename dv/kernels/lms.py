import numpy as np

from dv.model import isa
from dv.kernels.common import INPUT_BASE, Kernel, build_params, emit_tail, sat16, vreg_mask
from dv.kernels.dot import reduce_accumulator
from dv.kernels.schedule import Straight, rotations

MIN_TAPS = 32
SAMPLES = 128
STEP = 8192       # mu = 0.25 in Q15
DESIRED_BASE = 0x3000
OUTPUT_BASE = 0x3800
WEIGHTS_BASE = 0x4000
ZERO = 0


# STIMULUS AND REFERENCE
def stimulus(seed, taps):
    """Input and desired signal from an unknown FIR with a little noise."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-8192, 8192, SAMPLES + taps, dtype=np.int64)
    plant = rng.integers(-6000, 6000, taps, dtype=np.int64)
    d = np.array([(plant * x[n:n + taps]).sum() >> 15 for n in range(SAMPLES)])
    d = np.clip(d + rng.integers(-64, 64, SAMPLES), -32768, 32767)
    d[40:44] = 32767  # drives the error to saturation
    return x.astype(np.int16), d.astype(np.int16)


def reference(x, d, taps):
    """Sample-by-sample LMS: every product rounded half up from Q30 and saturated."""
    w = np.zeros(taps, dtype=np.int64)
    half = 1 << 14
    y = np.zeros(SAMPLES, dtype=np.int64)
    for n in range(SAMPLES):
        u = x[n:n + taps].astype(np.int64)
        y[n] = sat16((int((w * u).sum()) + half) >> 15)
        error = int(sat16(int(d[n]) - int(y[n])))
        gain = (STEP * error + half) >> 15
        w = sat16(w + sat16((gain * u + half) >> 15)).astype(np.int64)
    return y.astype(np.int16), w.astype(np.int16)


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    vbytes = vlen // 8
    lanes = vlen // 16
    taps = max(MIN_TAPS, lanes)
    vectors = taps // lanes
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('lms', params, program)

    x, d = stimulus(seed, taps)
    program.data(INPUT_BASE, np.concatenate([x, np.zeros(lanes, dtype=np.int16)]), 2)
    program.data(DESIRED_BASE, d, 2)
    program.data(OUTPUT_BASE, bytes(2 * SAMPLES))
    program.data(WEIGHTS_BASE, bytes(2 * taps))

    weights = list(range(vectors))              # v0 to v3
    window = [4 + j for j in range(vectors)]    # v4 to v7, reloaded for the update
    mask_v, filler_v = 8, 15
    scratch = [9, 10, 11, 12, 13, 14, 5, 6, 7]
    deltas = [9 + j for j in range(vectors)]
    rx, rd, ry, rcount, rmask, rstep, rhalf, rlow, rhigh = 1, 2, 3, 4, 5, 6, 7, 8, 9
    shift_regs = [10 + n for n in range(len(rotations(vbytes, 4)))]
    t0, t1, t2, rresult, rdes, rerr, rgain, rtemp = 16, 17, 18, 19, 20, 21, 22, 23
    more = 1

    # constants, zero weights
    program.at(boot)
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(ZERO, 0), isa.movk(rx, INPUT_BASE), isa.movk(rd, DESIRED_BASE),
                 isa.movk(ry, OUTPUT_BASE), isa.movk(rcount, SAMPLES),
                 isa.movk(rmask, 0xFFFF), isa.mvkh(rmask, 0), isa.movk(rstep, STEP),
                 isa.movk(rhalf, 1 << 14), isa.movk(rlow, -32768), isa.movk(rhigh, 32767))
    for register, shift in zip(shift_regs, rotations(vbytes, 4)):
        straight.add(isa.movk(register, shift))
    straight.add(isa.vbcst(mask_v, rmask, 'i32'))
    for w in weights:
        straight.add(isa.vbcst(w, ZERO, 'i16'))
    straight.emit(program)

    # SAMPLE BODY
    # The error of a sample feeds the weights that the next sample reads, so
    # samples cannot overlap and the body is one dependent chain.
    program.label('outer')
    program.label('sample')
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))

    # filter output
    for j in range(vectors):
        straight.add(isa.vld(window[j], rx, j * vbytes // 2, e=1))
    for j in range(vectors):
        straight.add(isa.vmac(0, weights[j], window[j], ow=(j == 0)))
    sums = reduce_accumulator(straight, 0, mask_v, scratch, shift_regs)
    straight.add(isa.ld(rdes, rd, 1, size='h', pi=True))
    straight.add(isa.sync(vreg_mask(*sums)))
    straight.add(isa.vext(t0, sums[0], ZERO, 'w'), isa.vext(t1, sums[1], ZERO, 'w'),
                 isa.vext(t2, sums[2], ZERO, 'w'))

    # y = sat16((sum + 2^14) >> 15) from the slice sums
    straight.add(isa.add(t0, t0, rhalf), isa.srai(t0, t0, 15), isa.slli(t1, t1, 1),
                 isa.slli(t2, t2, 17), isa.add(rresult, t0, t1), isa.add(rresult, rresult, t2),
                 isa.max_(rresult, rresult, rlow), isa.min_(rresult, rresult, rhigh))
    straight.add(isa.st(rresult, ry, 1, size='h', pi=True))

    # error and step
    straight.add(isa.sub(rerr, rdes, rresult), isa.max_(rerr, rerr, rlow), isa.min_(rerr, rerr, rhigh))
    straight.add(isa.mpy(rgain, rstep, rerr), isa.add(rgain, rgain, rhalf),
                 isa.srai(rgain, rgain, 15))

    # weight update, window reloaded because the reduction used its registers
    for j in range(vectors):
        straight.add(isa.vld(window[j], rx, j * vbytes // 2, e=1))
    straight.add(isa.addi(rx, rx, 2), isa.addi(rcount, rcount, -1))
    straight.add(isa.cmpi(more, rcount, 0, 'gt'))
    for j in range(vectors):
        straight.add(isa.vmacs(1 + j, window[j], rgain, ow=True))
    for j in range(vectors):
        straight.add(isa.vmova(deltas[j], 1 + j, 15, 'hup', s=True))
    for j in range(vectors):
        straight.add(isa.varith(weights[j], weights[j], deltas[j], 'i16', True, 'add'))
    straight.emit(program)
    program.emit(isa.packet([isa.b('sample', g=('p', more))]))
    for _ in range(3):
        program.emit(isa.packet([isa.nop()]))

    # final weights
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(rtemp, WEIGHTS_BASE))
    for j in range(vectors):
        straight.add(isa.vst(weights[j], rtemp, vbytes // 4, e=2, pi=True))
    straight.emit(program)
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    y, w = reference(x, d, taps)
    kernel.expect('y', OUTPUT_BASE, y)
    kernel.expect('w', WEIGHTS_BASE, w)
    kernel.x, kernel.d, kernel.expected = x, d, (y, w)
    return kernel
