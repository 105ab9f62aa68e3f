import numpy as np
import scipy.signal

from dv.model import isa
from dv.kernels.common import INPUT_BASE, Kernel, build_params, emit_tail, sat16
from dv.kernels.schedule import Straight

SECTIONS = 4
COEF_SHIFT = 14
SAMPLES = 2048  # over all channels
MAC_OPS = 6     # five MACs and the move-out per section and sample
ZERO = 0


# COEFFICIENTS
def coefficients():
    """Eighth-order Butterworth low-pass, gain spread evenly over the sections, in Q14."""
    sos = scipy.signal.butter(2 * SECTIONS, 0.25, output='sos')
    gain = np.prod(sos[:, 0]) ** (1.0 / SECTIONS)
    sos[:, :3] = sos[:, :3] / sos[:, [0]] * gain
    quantized = np.rint(sos * (1 << COEF_SHIFT)).astype(np.int64)
    return quantized  # rows b0 b1 b2 a0 a1 a2


# STIMULUS AND REFERENCE
def stimulus(seed, channels, length):
    """One column per channel. Even channels stay small enough for a float check,
    odd channels are full scale so that the sections saturate."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-32768, 32768, (length, channels), dtype=np.int64)
    x[:, 0::2] //= 8
    x[length // 4:length // 4 + 16, 1::2] = 32767
    x[length // 2:length // 2 + 16, 1::2] = -32768
    return x.astype(np.int16)


def reference(sos, x):
    """Direct form I per section, rounded half up and saturated to int16 on every output."""
    signal = x.astype(np.int64)
    half = 1 << (COEF_SHIFT - 1)
    for b0, b1, b2, _, a1, a2 in sos:
        out = np.zeros_like(signal)
        x1 = x2 = y1 = y2 = np.zeros(signal.shape[1], dtype=np.int64)
        for t in range(signal.shape[0]):
            acc = b0 * signal[t] + b1 * x1 + b2 * x2 - a1 * y1 - a2 * y2
            y = sat16((acc + half) >> COEF_SHIFT).astype(np.int64)
            out[t] = y
            x2, x1, y2, y1 = x1, signal[t], y1, y
        signal = out
    return signal.astype(np.int16)


def float_check(sos, x, fixed, tolerance=48):
    """Small channels against sosfilt with the quantized coefficients."""
    sos_float = sos.astype(np.float64) / (1 << COEF_SHIFT)
    sos_float[:, 3] = 1.0
    ideal = scipy.signal.sosfilt(sos_float, x[:, 0::2].astype(np.float64), axis=0)
    error = np.abs(ideal - fixed[:, 0::2].astype(np.float64)).max()
    if error > tolerance:
        raise AssertionError(f'fixed-point IIR is {error:.1f} LSB from sosfilt')
    return error


def const(straight, register, value):
    straight.add(isa.movk(register, value & 0xFFFF))
    if not -0x8000 <= value < 0x8000:
        straight.add(isa.mvkh(register, (value >> 16) & 0xFFFF))


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    vbytes = vlen // 8
    channels = vlen // 16
    length = max(64, SAMPLES // channels)
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('iir', params, program)

    sos = coefficients()
    x = stimulus(seed, channels, length)

    # one delay line per signal z0 (input) to z4 (output), one vector per sample
    before, after = SECTIONS + 2, SECTIONS + 1
    line = (before + length + after) * vbytes

    def address(signal, time):
        return INPUT_BASE + signal * line + (before + time) * vbytes

    program.data(INPUT_BASE, bytes((SECTIONS + 1) * line))
    program.data(address(0, 0), x.reshape(-1), 2)

    # MODULO SCHEDULE
    # Round n runs section s on sample n - s, so a round only reads what earlier
    # rounds stored. Positions count packets inside a round. A load sits four
    # packets ahead of its MAC and a store four packets behind the move-out.
    rounds = length + SECTIONS - 1
    period = MAC_OPS * SECTIONS
    operands = (0, 1, 2, 3)
    outputs = (4, 5)
    filler_v = 15
    pointers = [1 + j for j in range(SECTIONS + 1)]
    rcount = 6
    coef = [[10 + 5 * s + k for k in range(5)] for s in range(SECTIONS)]

    accesses = []  # (position, kind, signal, time - round, register)
    for s in range(SECTIONS):
        sources = [(s, -s), (s, -s - 1), (s, -s - 2), (s + 1, -s - 1), (s + 1, -s - 2)]
        for k, (signal, lag) in enumerate(sources):
            c = MAC_OPS * s + k
            accesses.append((c - 4, 'load', signal, lag, operands[c % 4]))
        accesses.append((MAC_OPS * s + 9, 'store', s + 1, -s, outputs[s % 2]))

    # one pointer increment per signal and round, placed so every offset fits simm7 words
    def offsets(signal, bump):
        result = []
        for position, kind, sig, lag, _ in accesses:
            if sig == signal:
                shift = position // period
                after_bump = position % period > bump
                result.append(lag + signal - shift - after_bump)
        return result

    bumps = {}
    for signal in range(SECTIONS + 1):
        for bump in sorted(range(period), key=lambda c: -c):
            if bump in bumps.values():
                continue
            if all(-256 <= o * vbytes <= 252 for o in offsets(signal, bump)):
                bumps[signal] = bump
                break
        else:
            raise ValueError(f'no increment slot keeps the offsets of z{signal} in range')

    def offset_words(signal, lag, position):
        shift = position // period
        after_bump = position % period > bumps[signal]
        return (lag + signal - shift - after_bump) * vbytes // 4

    def position_ops(c, include):
        ops = []
        for s in range(SECTIONS):
            k = c - MAC_OPS * s
            if include(0) and 0 <= k < 5:
                ops.append(isa.vmacs(0, operands[c % 4], coef[s][k],
                                     ow=(k == 0)))
            elif include(0) and k == 5:
                ops.append(isa.vmova(outputs[s % 2], 0, COEF_SHIFT, 'hup', s=True))
        for position, kind, signal, lag, register in accesses:
            if position % period != c or not include(position // period):
                continue
            off = offset_words(signal, lag, position)
            if kind == 'load':
                ops.append(isa.vld(register, pointers[signal], off, e=2))
            else:
                ops.append(isa.vst(register, pointers[signal], off, e=2))
        for signal, bump in bumps.items():
            if bump == c:
                ops.append(isa.addi(pointers[signal], pointers[signal], vbytes))
        return ops

    # constants, coefficients and pointers
    program.at(boot)
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(ZERO, 0), isa.movk(rcount, rounds))

    # the first round stores the move-out of a round that never ran, so it must hold zeros
    for register in outputs:
        straight.add(isa.vbcst(register, ZERO, 'i16'))
    for s in range(SECTIONS):
        b0, b1, b2, _, a1, a2 = (int(v) for v in sos[s])
        for k, value in enumerate((b0, b1, b2, -a1, -a2)):
            straight.add(isa.movk(coef[s][k], value))
    for signal in range(SECTIONS + 1):
        start = address(signal, -signal) - (vbytes if bumps[signal] >= period - 4 else 0)
        const(straight, pointers[signal], start)
    straight.emit(program)

    # prologue, the tail of round -1
    for c in range(period - 4, period):
        ops = position_ops(c, lambda shift: shift == -1)
        if c == period - 4:
            ops.append(isa.loop(0, 'body', 'body_end', rcount))
        program.emit(isa.packet(ops))

    # LOOP BODY
    program.label('outer')
    program.label('body')
    for c in range(period):
        if c == period - 1:
            program.label('body_end')
        program.emit(isa.packet(position_ops(c, lambda shift: True)))

    # epilogue, the stores that belong to the last round
    for c in range(4):
        ops = position_ops(c, lambda shift: shift == 1)
        if not any((word >> 22) & 7 >= 4 for word in ops):
            ops.append(isa.vbcst(filler_v, ZERO, 'i32'))
        program.emit(isa.packet(ops))
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    expected = reference(sos, x)
    kernel.float_error = float_check(sos, x, expected)
    kernel.expect('y', address(SECTIONS, 0), expected.reshape(-1))
    kernel.x, kernel.sos, kernel.expected = x, sos, expected
    return kernel
