import numpy as np

from dv.model import isa
from dv.kernels.common import INPUT_BASE, TAPS_BASE, Kernel, build_params, emit_tail
from dv.kernels.schedule import Straight

DIMENSION = 16
CODEWORDS = 64
MIN_INPUTS = 64
SHIFT = 4          # MSE = squared error / 16, rounded half up
PERIOD = 20        # packets per codeword
TABLE_BASE = 0x3000
ZERO = 0


# STIMULUS AND REFERENCE
def stimulus(seed, inputs):
    """Centred 8-bit data in int16, so the MSE always fits 16 unsigned bits.

    Some inputs are exact copies of codewords, and codewords 40 and 9 are equal
    so that a tie must resolve to the first one."""
    rng = np.random.default_rng(seed)
    codebook = rng.integers(-128, 128, (CODEWORDS, DIMENSION), dtype=np.int64)
    codebook[40] = codebook[9]
    vectors = rng.integers(-128, 128, (inputs, DIMENSION), dtype=np.int64)
    vectors[3] = codebook[40]
    vectors[5] = codebook[63]
    vectors[6] = np.clip(codebook[17] + 1, -128, 127)
    return vectors.astype(np.int16), codebook.astype(np.int16)


def reference(vectors, codebook):
    diff = vectors.astype(np.int64)[:, None, :] - codebook.astype(np.int64)[None, :, :]
    mse = ((diff * diff).sum(axis=2) + (1 << (SHIFT - 1))) >> SHIFT
    best = np.argmin(mse, axis=1)
    return mse, best, mse[np.arange(len(vectors)), best]


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    vbytes = vlen // 8
    lanes = vlen // 16
    inputs = max(MIN_INPUTS, 2 * lanes)
    batches = inputs // lanes
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('vq', params, program)

    vectors, codebook = stimulus(seed, inputs)
    mse, best, least = reference(vectors, codebook)

    # inputs in lanes, one register per component; codebook row-major for scalar loads
    transposed = vectors.reshape(batches, lanes, DIMENSION).transpose(0, 2, 1)
    program.data(INPUT_BASE, transposed.reshape(-1), 2)
    padded = np.zeros((CODEWORDS + 2) * DIMENSION, dtype=np.int16)
    padded[:CODEWORDS * DIMENSION] = codebook.reshape(-1)
    program.data(TAPS_BASE, padded, 2)
    slots = CODEWORDS + 2
    table = TABLE_BASE
    results = table + batches * slots * vbytes
    program.data(table, bytes(batches * slots * vbytes + 2 * batches * vbytes))

    components = (0, 1, 2, 3)
    diffs = (4, 5)
    error, least_v, index_v, code_v = 6, 7, 8, 9
    fill_low, fill_mid, fill_top, filler_v = 10, 11, 12, 15
    rv, rcb, rj, rtab, rres, rspan, rbatch = 1, 2, 3, 4, 5, 6, 7
    rones, rlow, rmid = 8, 9, 10
    rc = (11, 12, 13, 14)

    # constants and accumulator fill vectors
    program.at(boot)
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(ZERO, 0), isa.movk(rv, INPUT_BASE - DIMENSION * vbytes),
                 isa.movk(rtab, table), isa.movk(rres, results),
                 isa.movk(rspan, DIMENSION * vbytes), isa.movk(rbatch, batches),
                 isa.movk(rones, 0xFFFF), isa.movk(rlow, 0xFFF0), isa.movk(rmid, 0x000F))
    # An accumulator of 0xffff0 moves out as 0xffff, the largest MSE, so the two
    # codewords in flight before the first one never win.
    straight.add(isa.vbcst(fill_low, rlow, 'i16'), isa.vbcst(fill_mid, rmid, 'i16'),
                 isa.vbcst(fill_top, ZERO, 'i16'))

    # The batch setup writes a0 one slice at a time, so it is cleared whole
    # first, to keep the slices not yet written defined in the write log.
    straight.add(isa.vmac(0, fill_top, fill_top, ow=True))
    straight.add(isa.loop(1, 'outer', 'outer_end', rbatch))
    straight.emit(program)

    # BATCH SETUP
    program.label('outer')
    program.emit(isa.packet([isa.vbcst(least_v, rones, 'i16'), isa.vaccr(1, fill_low, 0, 0),
                             isa.movk(rj, -2),
                             isa.loopi(0, 'body', 'body_end', CODEWORDS + 2)]))
    program.emit(isa.packet([isa.vbcst(error, rones, 'i16'), isa.vaccr(1, fill_mid, 0, 1),
                             isa.movk(rcb, TAPS_BASE)]))
    program.emit(isa.packet([isa.vbcst(index_v, ZERO, 'i16'), isa.vaccr(1, fill_top, 0, 2),
                             isa.add(rv, rv, rspan)]))
    program.emit(isa.packet([isa.vbcst(diffs[0], ZERO, 'i16')]))
    program.emit(isa.packet([isa.vbcst(diffs[1], ZERO, 'i16')]))

    # CODEWORD PERIOD
    # Slots 0 to 3 finish codeword c - 2 (its MSE lands in slot 6 of the period
    # before), slots 4 to 19 form the differences of codeword c, and the MACs
    # trail them by two packets, so the last two and the move-out spill into the
    # next period.
    program.label('body')
    for slot in range(PERIOD):
        ops = []
        if slot == 0:
            ops += [isa.vbcst(code_v, rj, 'i16'), isa.vst(error, rtab, vbytes // 4, e=2, pi=True)]
        elif slot == 1:
            ops.append(isa.vcmp(0, error, least_v, 'i16', 'ltu'))
        elif slot == 2:
            ops += [isa.varith(least_v, least_v, error, 'i16', False, 'minu'),
                    isa.vmova(error, 0, SHIFT, 'hup')]
        elif slot == 3:
            ops.append(isa.vsel(index_v, code_v, index_v, 0))
        else:
            d = slot - 4
            ops.append(isa.variths(diffs[d % 2], components[d % 4], rc[d % 4], 'i16', False, 'sub'))
        if slot < DIMENSION:
            ops.append(isa.vld(components[slot % 4], rv, vbytes // 4, e=2, pi=True))
        if 1 <= slot <= DIMENSION:
            ops.append(isa.ld(rc[(slot - 1) % 4], rcb, 1, size='h', pi=True))
        mac = slot - 6 if slot >= 6 else slot + PERIOD - 6
        if mac < DIMENSION:
            ops.append(isa.vmac(0, diffs[mac % 2], diffs[mac % 2], ow=(mac == 0)))
        if slot == DIMENSION:
            ops.append(isa.addi(rj, rj, 1))
        if slot == DIMENSION + 1:
            ops.append(isa.sub(rv, rv, rspan))
        if slot == PERIOD - 1:
            program.label('body_end')
        program.emit(isa.packet(ops))

    # batch results
    program.emit(isa.packet([isa.vst(least_v, rres, vbytes // 4, e=2, pi=True)]))
    program.label('outer_end')
    program.emit(isa.packet([isa.vst(index_v, rres, vbytes // 4, e=2, pi=True)]))
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    for b in range(batches):
        rows = slice(b * lanes, (b + 1) * lanes)
        for c in range(CODEWORDS):
            kernel.expect(f'mse{b}.{c}', table + (b * slots + c + 2) * vbytes,
                          mse[rows, c].astype(np.uint16))
        kernel.expect(f'least{b}', results + 2 * b * vbytes, least[rows].astype(np.uint16))
        kernel.expect(f'best{b}', results + (2 * b + 1) * vbytes, best[rows].astype(np.int16))
    kernel.vectors, kernel.codebook, kernel.expected = vectors, codebook, (mse, best, least)
    return kernel
