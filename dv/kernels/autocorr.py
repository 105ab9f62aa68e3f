import math

import numpy as np
import scipy.signal

from dv.model import isa
from dv.kernels.common import INPUT_BASE, Kernel, build_params, emit_tail
from dv.kernels.schedule import Straight

LENGTH = 1024
MIN_LAGS = 32
RESULT_BASE = 0x6000
ZERO = 0


# STIMULUS AND REFERENCE
def stimulus(seed):
    """An int16 sequence with a full-scale square wave stretch for large lag sums."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-32768, 32768, LENGTH, dtype=np.int64)
    x[200:456] = np.where(np.arange(256) % 64 < 32, 32767, -32768)
    return x.astype(np.int16)


def reference(x, lags):
    wide = x.astype(np.int64)
    return np.correlate(wide, wide, mode='full')[LENGTH - 1:LENGTH - 1 + lags]


def reference_scipy(x, lags):
    wide = x.astype(np.int64)
    full = scipy.signal.correlate(wide, wide, mode='full', method='direct')
    return full[LENGTH - 1:LENGTH - 1 + lags]


def slices(values):
    """The three 16-bit accumulator slices of each 48-bit value."""
    wrapped = np.asarray(values, dtype=np.int64) & ((1 << 48) - 1)
    return [((wrapped >> (16 * k)) & 0xFFFF).astype(np.uint16) for k in range(3)]


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    vbytes = vlen // 8
    lanes = vlen // 16
    groups = max(1, MIN_LAGS // lanes)
    lags = groups * lanes
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('autocorr', params, program)

    x = stimulus(seed)
    padded = np.zeros(LENGTH + lags + 8 * lanes, dtype=np.int16)
    padded[:LENGTH] = x
    program.data(INPUT_BASE, padded, 2)
    program.data(RESULT_BASE, bytes(3 * groups * vbytes))

    # One MAC task per packet, task t = sample * groups + group. The multiplier
    # x[n] is lane 0 of the group 0 window of sample n, so that window stays in
    # the ring until the last group of the sample has used it.
    ring = 4 * math.ceil(max(4, groups + 3) / 4)
    body = math.lcm(ring, groups)
    tasks = LENGTH * groups
    windows = tuple(range(ring))
    zero_v, filler_v = 8, 15
    rwin, rcount, rout = 1, 2, 3

    def task_ops(q):
        ops = []
        sample, group = divmod(q, groups)
        if group == 0:
            ops.append(isa.vld(windows[q % ring], rwin, 1, e=1, pi=True))
        else:
            ops.append(isa.vld(windows[q % ring], rwin, group * lanes - 1, e=1))
        if q >= 4:
            sample, group = divmod(q - 4, groups)
            ops.append(isa.vmacb(group, windows[(q - 4) % ring],
                                 windows[sample * groups % ring], ZERO))
        return ops

    # constants, pointers and cleared accumulators
    program.at(boot)
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(ZERO, 0), isa.movk(rwin, INPUT_BASE), isa.movk(rcount, tasks // body),
                 isa.movk(rout, RESULT_BASE))
    straight.add(isa.vbcst(zero_v, ZERO, 'i16'))
    for group in range(groups):
        straight.add(isa.vmac(group, zero_v, zero_v, ow=True))
    straight.emit(program)

    # prologue, loads four tasks ahead
    for q in range(4):
        ops = task_ops(q)
        if q == 0:
            ops.append(isa.loop(0, 'body', 'body_end', rcount))
        program.emit(isa.packet(ops))

    # LOOP BODY
    program.label('outer')
    program.label('body')
    for q in range(4, 4 + body):
        if q == 3 + body:
            program.label('body_end')
        program.emit(isa.packet(task_ops(q)))

    # slices of every lag group to memory
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.pending([('v', w) for w in windows], 3)
    out = (9, 10, 11, 12, 13, 14)
    n = 0
    for group in range(groups):
        for k in range(3):
            straight.add(isa.vaccr(0, out[n % len(out)], group, k))
            straight.add(isa.vst(out[n % len(out)], rout, vbytes // 4, e=2, pi=True))
            n += 1
    straight.emit(program)
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    expected = reference(x, lags)
    if not np.array_equal(expected, reference_scipy(x, lags)):
        raise AssertionError('NumPy and SciPy references disagree')
    planes = slices(expected)
    for group in range(groups):
        for k in range(3):
            kernel.expect(f'r{group}.{k}', RESULT_BASE + (3 * group + k) * vbytes,
                          planes[k][group * lanes:(group + 1) * lanes])
    kernel.x, kernel.expected = x, expected
    return kernel
