import numpy as np

from dv.model import isa
from dv.kernels.common import INPUT_BASE, Kernel, build_params, emit_tail, vreg_mask
from dv.kernels.schedule import Straight, rotations

LENGTH = 4096
RESULT_BASE = 0x7000
ZERO = 0


# STIMULUS AND REFERENCE
def stimulus(seed):
    """Two int16 vectors, with a stretch of -32768 squares that drives the sum past 32 bits."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-32768, 32768, LENGTH, dtype=np.int64)
    y = rng.integers(-32768, 32768, LENGTH, dtype=np.int64)
    x[1000:1600] = -32768
    y[1000:1600] = -32768
    return x.astype(np.int16), y.astype(np.int16)


def wrap48(value):
    value = int(value) & ((1 << 48) - 1)
    return value - (1 << 48) if value >> 47 else value


def reference(x, y):
    return wrap48(np.dot(x.astype(np.int64), y.astype(np.int64)))


# ACCUMULATOR TO SCALAR
def reduce_accumulator(straight, acc, mask, vregs, shift_regs):
    """Sums the 48-bit lanes of acc as three sums of 16-bit slices in int32 lanes.

    mask holds 0x0000ffff in every word and vregs nine scratch registers. The
    slice sums end in lane 0 of vregs[0], vregs[3] and vregs[6].
    """
    groups = [vregs[3 * k:3 + 3 * k] for k in range(3)]
    for k, (total, low, high) in enumerate(groups):
        straight.add(isa.vaccr(0, total, acc, k))

    # every slice is taken as unsigned, the top one is sign-extended on the scalar side
    for total, low, high in groups:
        straight.add(isa.vlogic(low, total, mask, 'and'))
    for total, low, high in groups:
        straight.add(isa.vshi(high, total, 16, 'i32', 'srl'))
    for total, low, high in groups:
        straight.add(isa.varith(total, low, high, 'i32', False, 'add'))
    for shift in shift_regs:
        for total, low, high in groups:
            straight.add(isa.vwin(low, total, total, shift))
        for total, low, high in groups:
            straight.add(isa.varith(total, total, low, 'i32', False, 'add'))
    return [group[0] for group in groups]


def combine_slices(straight, sums, low, high, scratch, carry):
    """low:high = sums[0] + sums[1]<<16 + sums[2]<<32, sign-extended from bit 47."""
    t0, t1, t2 = sums
    straight.add(isa.slli(scratch, t1, 16))
    straight.add(isa.add(low, t0, scratch))
    straight.add(isa.cmp(carry, low, scratch, 'ltu'))
    straight.add(isa.srli(scratch, t1, 16))
    straight.add(isa.add(high, t2, scratch))
    straight.add(isa.addi(high, high, 1, g=('p', carry)))
    straight.add(isa.slli(high, high, 16))
    straight.add(isa.srai(high, high, 16))


# KERNEL
def build(build='small', seed=1, boot=0):
    params = build_params(build)
    vlen = params['vlen']
    vbytes = vlen // 8
    program = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    kernel = Kernel('dot', params, program)

    x, y = stimulus(seed)
    x_base = INPUT_BASE
    # An odd vector offset puts the two loads of a packet on opposite bank halves.
    y_base = x_base + 2 * LENGTH + 9 * vbytes
    program.data(x_base, x, 2)
    program.data(y_base, y, 2)
    program.data(RESULT_BASE, bytes(8))

    xs, ys = (0, 1, 2, 3), (4, 5, 6, 7)
    zero_v = 8
    filler_v = 15
    rx, ry, rcount, rmask, rout = 1, 2, 3, 4, 5
    shift_regs = [6 + n for n in range(len(rotations(vbytes, 4)))]
    t_regs = (12, 13, 14)
    rlow, rhigh, rscratch = 15, 16, 17
    carry = 1
    step = vbytes // 4

    # constants and pointers
    program.at(boot)
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.add(isa.movk(ZERO, 0), isa.movk(rx, x_base), isa.movk(ry, y_base),
                 isa.movk(rcount, LENGTH // (vlen // 16) // 4), isa.movk(rmask, 0xFFFF),
                 isa.mvkh(rmask, 0), isa.movk(rout, RESULT_BASE))
    for register, shift in zip(shift_regs, rotations(vbytes, 4)):
        straight.add(isa.movk(register, shift))
    straight.emit(program)

    # prologue, four vectors ahead of the MACs
    program.emit(isa.packet([isa.loop(0, 'body', 'body_end', rcount),
                             isa.vbcst(zero_v, ZERO, 'i16'),
                             isa.vld(xs[0], rx, step, e=2, pi=True),
                             isa.vld(ys[0], ry, step, e=2, pi=True)]))
    for p in range(1, 4):
        ops = [isa.vld(xs[p], rx, step, e=2, pi=True), isa.vld(ys[p], ry, step, e=2, pi=True)]
        if p == 2:
            ops.append(isa.vmac(0, zero_v, zero_v, ow=True))
        program.emit(isa.packet(ops))

    # LOOP BODY
    program.label('outer')
    program.label('body')
    for p in range(4):
        if p == 3:
            program.label('body_end')
        program.emit(isa.packet([isa.vmac(0, xs[p], ys[p]),
                                 isa.vld(xs[p], rx, step, e=2, pi=True),
                                 isa.vld(ys[p], ry, step, e=2, pi=True)]))

    # lane reduction and the 64-bit result
    straight = Straight(params, isa.vbcst(filler_v, ZERO, 'i32'))
    straight.pending([('v', n) for n in xs + ys], 3)
    straight.add(isa.vbcst(9, rmask, 'i32'))
    sums = reduce_accumulator(straight, 0, 9, list(range(0, 9)), shift_regs)
    straight.add(isa.sync(vreg_mask(*sums)))
    for register, vector in zip(t_regs, sums):
        straight.add(isa.vext(register, vector, ZERO, 'w'))
    combine_slices(straight, t_regs, rlow, rhigh, rscratch, carry)
    straight.add(isa.st(rlow, rout, 0, size='w'), isa.st(rhigh, rout, 1, size='w'))
    straight.emit(program)
    program.label('kend')
    program.emit(isa.packet([isa.sync(0, m=True)]))
    emit_tail(program)

    expected = reference(x, y)
    kernel.expect('dot', RESULT_BASE, np.array([expected], dtype=np.int64))
    kernel.x, kernel.y, kernel.expected = x, y, expected
    return kernel
