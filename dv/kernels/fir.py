import numpy as np
import scipy.signal

from dv.model import isa
from dv.kernels.common import (INPUT_BASE, OUTPUT_BASE, TAPS_BASE, Kernel, build_params,
                               emit_tail, round_shift, sat16, vreg_mask)

TAPS = 64
OUTPUTS = 2048
SHIFT = 15


# STIMULUS AND REFERENCE
def stimulus(seed):
    """Taps and input samples, with an impulse and two saturating stretches."""
    rng = np.random.default_rng(seed)
    taps = rng.integers(-4096, 4096, TAPS, dtype=np.int64)
    samples = rng.integers(-32768, 32768, OUTPUTS + TAPS, dtype=np.int64)

    # An impulse of 2^14 gives h[k]/2, so every odd tap lands on an exact half.
    samples[900:1100] = 0
    samples[1000] = 1 << 14

    sign = np.where(taps >= 0, 1, -1)
    samples[1400:1400 + TAPS] = 32767 * sign
    samples[1700:1700 + TAPS] = -32768 * sign
    return taps.astype(np.int16), samples.astype(np.int16)


def reference(taps, samples):
    sums = np.correlate(samples.astype(np.int64), taps.astype(np.int64), mode='valid')
    return sat16(round_shift(sums[:OUTPUTS], SHIFT))


def reference_scipy(taps, samples):
    """The same outputs through lfilter, exact because every sum fits a double."""
    sums = scipy.signal.lfilter(taps[::-1].astype(np.float64), [1.0],
                                samples.astype(np.float64))
    sums = np.rint(sums[TAPS - 1:TAPS - 1 + OUTPUTS]).astype(np.int64)
    return sat16(round_shift(sums, SHIFT))


# SMALL BUILD SCHEDULE
# Streamed taps, one output vector of 8 lanes per outer iteration, four inner
# iterations of 16 packets with one tap each.
def _emit_small(program, vlen, outputs):
    lanes = vlen // 16
    vbytes = vlen // 8
    if lanes != 8:
        raise ValueError('the streamed schedule needs 8 lanes')
    t = (0, 1)
    xa, xb, xc, xd = 2, 3, 4, 5
    w = (6, 7)
    out = 8
    lane_reg = [1 + n for n in range(8)]
    shift_reg = [9 + n for n in range(8)]
    rtap, rxab, rxcd, rout, rlast, rcount, rzero = 17, 18, 19, 20, 21, 22, 0
    last = 1
    rewind = -7 * vbytes  # eight vectors on, one back

    # constants and pointers, one SALU op per packet
    constants = [(rzero, 0)]
    constants += [(lane_reg[n], n) for n in range(8)]
    constants += [(shift_reg[n], 2 * n) for n in range(8)]
    constants += [(rtap, TAPS_BASE + 2 * vbytes), (rxab, INPUT_BASE + 2 * vbytes),
                  (rxcd, INPUT_BASE + vbytes), (rout, OUTPUT_BASE - 2 * vbytes),
                  (rlast, TAPS_BASE + 8 * vbytes), (rcount, outputs // lanes)]
    for register, value in constants:
        program.emit(isa.packet([isa.movk(register, value)]))

    # first taps, first input pair and zeroed sums
    program.emit(isa.packet([isa.vld(t[0], rtap, -2 * vbytes // 4, e=2),
                             isa.vbcst(out, rzero, 'i16')]))
    program.emit(isa.packet([isa.vld(xa, rxab, -2 * vbytes // 4, e=2),
                             isa.vld(xb, rxab, -vbytes // 4, e=2)]))
    program.emit(isa.packet([isa.sync(vreg_mask(t[0], xa, xb, out))]))
    program.emit(isa.packet([isa.vwin(w[0], xa, xb, shift_reg[0]),
                             isa.vmac(0, out, out, ow=True)]))
    program.emit(isa.packet([isa.vwin(w[1], xa, xb, shift_reg[1])]))
    program.emit(isa.packet([isa.sync(vreg_mask(w[0], w[1]))]))
    program.emit(isa.packet([isa.loop(1, 'outer', 'inner_end', rcount)]))

    # OUTER PACKET
    program.label('outer')
    program.emit(isa.packet([isa.loopi(0, 'inner', 'inner_end', 4),
                             isa.vmova(out, 0, SHIFT, 'hup', s=True, clr=True),
                             isa.vst(out, rout, vbytes // 4, e=2, pi=True)]))

    # INNER BODY
    extra = {
        0: [isa.vld(xc, rxcd, 2 * vbytes // 4, e=2, pi=True),
            isa.vld(xd, rxcd, vbytes // 4, e=2)],
        1: [isa.vld(t[1], rtap, -vbytes // 4, e=2)],
        2: [isa.cmp(last, rtap, rlast, 'eq')],
        3: [isa.addi(rxab, rxab, rewind, g=('p', last))],
        4: [isa.addi(rxcd, rxcd, rewind, g=('p', last))],
        5: [isa.addi(rtap, rtap, -8 * vbytes, g=('p', last))],
        6: [isa.vld(xa, rxab, 2 * vbytes // 4, e=2, pi=True),
            isa.vld(xb, rxab, vbytes // 4, e=2)],
        8: [isa.vld(t[0], rtap, 2 * vbytes // 4, e=2, pi=True)],
    }
    program.label('inner')
    for p in range(16):
        ahead = (p + 2) % 16
        source = (xa, xb) if ahead < 8 else (xc, xd)
        ops = [isa.vmacb(0, w[p % 2], t[p // 8], lane_reg[p % 8]),
               isa.vwin(w[p % 2], source[0], source[1], shift_reg[ahead % 8])]
        ops += extra.get(p, [])
        if p == 15:
            program.label('inner_end')
        program.emit(isa.packet(ops))
    return out, rout, vbytes


# WIDE SCHEDULE
# All taps stay in registers. An output vector needs taps // lanes tap
# registers and one more input vector than that, so the outer body is unrolled
# twice and the two input sets alternate.
def _emit_wide(program, vlen, n_salu, outputs, body):
    lanes = vlen // 16
    vbytes = vlen // 8
    segments = TAPS // lanes
    if TAPS % lanes or segments > 2 or n_salu < 2:
        raise ValueError('the wide schedule needs 32 or 64 lanes and two SALUs')
    tap_regs = (0, 8)[:segments]
    sets = ((1, 2, 9)[:segments + 1], (6, 7, 10)[:segments + 1])
    w = (3, 4)
    out = 5
    rlane, rshift, rzero, rtwo, rin, rout, rtap, rcount = 1, 2, 0, 3, 4, 5, 6, 7

    # seg_taps[s]: taps covered by the loop of segment s; the two after it
    # move to explicit packets whose windows come from the next input pair
    seg_taps = [lanes - 2] * (segments - 1) + [lanes]
    if any(n % body for n in seg_taps):
        raise ValueError(f'a {body}-packet body does not divide the segments')

    # constants and pointers
    constants = [(rzero, 0), (rtwo, 2), (rin, INPUT_BASE + vbytes),
                 (rout, OUTPUT_BASE - 2 * vbytes), (rtap, TAPS_BASE),
                 (rcount, outputs // lanes // 2)]
    for pair in range(0, len(constants), 2):
        program.emit(isa.packet([isa.movk(*c) for c in constants[pair:pair + 2]]))

    # taps, first input set and zeroed sums
    first = sets[0]
    program.emit(isa.packet([isa.vld(r, rtap, s * vbytes // 4, e=2)
                             for s, r in enumerate(tap_regs)] + [isa.vbcst(out, rzero, 'i16')]))
    program.emit(isa.packet([isa.vld(first[0], rin, -vbytes // 4, e=2),
                             isa.vld(first[1], rin, 0, e=2)]))
    if segments > 1:
        program.emit(isa.packet([isa.vld(first[2], rin, vbytes // 4, e=2)]))
    program.emit(isa.packet([isa.sync(vreg_mask(out, *tap_regs, *first))]))
    program.emit(isa.packet([isa.vmac(0, out, out, ow=True)]))
    program.emit(isa.packet([isa.loop(1, 'outer', 'end_b', rcount)]))

    def mac_packet(tap, source, extra=()):
        return isa.packet([isa.vmacb(0, w[tap % 2], tap_regs[tap // lanes], rlane),
                           isa.vwin(w[tap % 2], source[0], source[1], rshift),
                           isa.addi(rlane, rlane, 1), isa.addi(rshift, rshift, 2)] + list(extra))

    def end_label(segment, half):
        return 'end_b' if segment == segments - 1 and half else f'end{segment}_{half}'

    program.label('outer')
    for half in range(2):
        now, other = sets[half], sets[1 - half]

        # two packets ahead of the MACs
        program.emit(isa.packet([
            isa.vwin(w[0], now[0], now[1], rzero),
            isa.vmova(out, 0, SHIFT, 'hup', s=True, clr=True),
            isa.vst(out, rout, vbytes // 4, e=2, pi=True),
            isa.vld(other[0], rin, vbytes // 4, e=2, pi=True),
            isa.loopi(0, f'seg0_{half}', end_label(0, half), seg_taps[0] // body)]))
        program.emit(isa.packet([
            isa.vwin(w[1], now[0], now[1], rtwo),
            isa.movk(rlane, 0), isa.movk(rshift, 4)]
            + [isa.vld(r, rin, n * vbytes // 4, e=2) for n, r in enumerate(other[1:])]))

        tap = 0
        for segment in range(segments):
            if segment:
                # the last two taps of the segment before, windows from this pair
                pair = now[segment:segment + 2]
                program.emit(mac_packet(tap, pair, [
                    isa.loopi(0, f'seg{segment}_{half}', end_label(segment, half),
                              seg_taps[segment] // body)]))
                program.emit(mac_packet(tap + 1, pair))
                tap += 2
            program.label(f'seg{segment}_{half}')
            pair = now[segment:segment + 2]
            for b in range(body):
                if b == body - 1:
                    program.label(end_label(segment, half))
                program.emit(mac_packet(tap + b, pair))
            tap += seg_taps[segment]
    return out, rout, vbytes


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('fir', params, program)

    taps, samples = stimulus(seed)
    vbytes = vlen // 8
    span = -(-(OUTPUTS + TAPS) // (vlen // 16)) + 4  # input vectors, with read-ahead
    padded = np.zeros(span * vbytes // 2, dtype=np.int16)
    padded[:len(samples)] = samples
    program.data(TAPS_BASE, taps, 2)
    program.data(INPUT_BASE, padded, 2)
    program.data(OUTPUT_BASE - 2 * vbytes, bytes(2 * vbytes + 2 * OUTPUTS))

    program.at(boot)
    if vlen == 128:
        out, rout, vbytes = _emit_small(program, vlen, OUTPUTS)
    else:
        out, rout, vbytes = _emit_wide(program, vlen, params['n_salu'], OUTPUTS,
                                       4 if vlen // 16 == TAPS else 2)

    # last two output vectors
    program.emit(isa.packet([isa.vmova(out, 0, SHIFT, 'hup', s=True, clr=True),
                             isa.vst(out, rout, vbytes // 4, e=2, pi=True)]))
    program.emit(isa.packet([isa.sync(vreg_mask(out))]))
    program.emit(isa.packet([isa.vst(out, rout, 0, e=2)]))
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    expected = reference(taps, samples)
    if not np.array_equal(expected, reference_scipy(taps, samples)):
        raise AssertionError('NumPy and SciPy references disagree')
    kernel.expect('y', OUTPUT_BASE, expected)
    kernel.expect('pad', OUTPUT_BASE - 2 * vbytes, np.zeros(vbytes, dtype=np.int16))
    kernel.taps, kernel.samples, kernel.expected = taps, samples, expected
    return kernel
