import numpy as np

# ELEMENT TYPES
INT8, INT16, INT32, CINT16 = range(4)
LANE_BITS = {INT8: 8, INT16: 16, INT32: 32, CINT16: 16}
DTYPE = {8: '<i1', 16: '<i2', 32: '<i4'}
UDTYPE = {8: '<u1', 16: '<u2', 32: '<u4'}

ACC_BITS = 48
ACC_MASK = (1 << ACC_BITS) - 1

# VARITH FUNCTIONS
ADD, SUB, MIN, MAX, ABS, NEG, AVG, CONJ, MINU, MAXU = range(10)
SATURATING = {ADD, SUB, ABS, NEG, CONJ}
COMPLEX_FNS = {ADD, SUB, NEG, CONJ}

# SHIFT KINDS AND ROUNDING
SLL, SLL_SAT, SRL, SRA = range(4)
TRUNC, HALF_UP, HALF_EVEN, HALF_AWAY = range(4)


# LANE VIEWS
def lanes(vector, bits, signed=True):
    """Lanes of a byte vector as int64."""
    dtype = DTYPE[bits] if signed else UDTYPE[bits]
    return vector.view(dtype).astype(np.int64)


def pack(values, bits):
    """int64 lane values back to bytes, keeping the low bits of every lane."""
    mask = (1 << bits) - 1
    return (np.asarray(values, dtype=np.int64) & mask).astype(UDTYPE[bits]).view(np.uint8).copy()


def saturate(values, bits):
    return np.clip(values, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def wrap_signed(values, bits):
    values = np.asarray(values, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(values >= (1 << (bits - 1)), values - (1 << bits), values)


def splat(value, bits, count):
    """A scalar truncated to the lane, repeated over count lanes."""
    return np.full(count, wrap_signed(np.int64(value), bits), dtype=np.int64)


# ROUNDING SHIFT
def round_shift(values, count, rnd):
    """values / 2^count rounded by rnd, on exact int64 values."""
    values = np.asarray(values, dtype=np.int64)
    if count == 0:
        return values.copy()
    half = np.int64(1) << np.int64(count - 1)
    floor = values >> np.int64(count)
    if rnd == TRUNC:
        return floor
    if rnd == HALF_UP:
        return (values + half) >> np.int64(count)
    remainder = values - (floor << np.int64(count))
    if rnd == HALF_EVEN:
        up = (remainder > half) | ((remainder == half) & ((floor & 1) == 1))
        return floor + up.astype(np.int64)
    magnitude = (np.abs(values) + half) >> np.int64(count)
    return np.where(values < 0, -magnitude, magnitude)


# VARITH
def varith(a, b, etype, saturated, fn):
    bits = LANE_BITS[etype]
    if fn in (MINU, MAXU):
        ua, ub = lanes(a, bits, False), lanes(b, bits, False)
        return pack(np.minimum(ua, ub) if fn == MINU else np.maximum(ua, ub), bits)

    sa, sb = lanes(a, bits), lanes(b, bits)
    if fn == ADD:
        result = sa + sb
    elif fn == SUB:
        result = sa - sb
    elif fn == MIN:
        result = np.minimum(sa, sb)
    elif fn == MAX:
        result = np.maximum(sa, sb)
    elif fn == ABS:
        result = np.abs(sa)
    elif fn == NEG:
        result = -sa
    elif fn == AVG:
        result = (sa + sb + 1) >> 1
    elif fn == CONJ:
        result = sa.copy()
        result[1::2] = -sa[1::2]
    else:
        raise ValueError(f'VARITH function {fn}')

    if saturated:
        result = saturate(result, bits)
    return pack(result, bits)


def scalar_operand(scalar, etype, nbytes):
    """The vector form of a scalar operand; a complex one holds the whole pair."""
    return vbroadcast(scalar, etype, nbytes)


def varith_scalar(a, scalar, etype, saturated, fn):
    return varith(a, scalar_operand(scalar, etype, len(a)), etype, saturated, fn)


# SHIFTS
def vshift(a, count, etype, kind, rnd):
    """Per-lane shift by an unsigned count."""
    bits = LANE_BITS[etype]
    if kind == SLL:
        if count >= bits:
            return np.zeros_like(a)
        return pack(lanes(a, bits, False) << np.int64(count), bits)

    if kind == SLL_SAT:
        signed = lanes(a, bits)
        if count >= bits:
            top = (1 << (bits - 1)) - 1
            result = np.where(signed > 0, top, np.where(signed < 0, -top - 1, 0))
        else:
            result = saturate(signed << np.int64(count), bits)
        return pack(result, bits)

    # Counts past the lane width all give the same rounded result, so they are
    # clamped to keep the arithmetic inside int64.
    count = min(count, bits + 1)
    source = lanes(a, bits, signed=(kind == SRA))
    return pack(round_shift(source, count, rnd), bits)


# COMPARES
def compare(x, y, cond):
    return [x == y, x != y, x < y, x <= y, x > y, x >= y][cond]


def vcompare(a, b, etype, cond):
    """Per-byte lane predicate of (a cond b)."""
    bits = LANE_BITS[etype]
    signed = cond < 6
    x, y = lanes(a, bits, signed), lanes(b, bits, signed)
    if cond >= 6:
        result = x < y if cond == 6 else x >= y
    else:
        result = compare(x, y, cond)
    return np.repeat(result, bits // 8)


# LOGIC
def plogic(a, b, fn):
    """PLOG and VLPLOG functions on bool arrays or ints 0/1."""
    if fn == 0:
        return a & b
    if fn == 1:
        return a | b
    if fn == 2:
        return a ^ b
    if fn == 3:
        return a & ~b if isinstance(a, np.ndarray) else a & (1 - b)
    if fn == 4:
        return ~a if isinstance(a, np.ndarray) else 1 - a
    return a.copy() if isinstance(a, np.ndarray) else a


def vlogic(a, b, fn):
    return [a & b, a | b, a ^ b, a & ~b, ~a][fn]


# PERMUTES
def vbroadcast(scalar, etype, nbytes):
    bits = 32 if etype == CINT16 else LANE_BITS[etype]
    return pack(splat(scalar, bits, nbytes * 8 // bits), bits)


def vshuffle(a, b, etype):
    bits = LANE_BITS[etype]
    count = len(a) * 8 // bits
    source = lanes(a, bits, False)
    index = lanes(b, bits, False) % count
    return pack(source[index], bits)


def vwindow(a, b, shift):
    nbytes = len(a)
    both = np.concatenate([a, b])
    shift %= nbytes
    return both[shift:shift + nbytes].copy()


# MAC
def wrap_acc(values):
    return wrap_signed(values, ACC_BITS)


def mac_products(op, a, b, scalar, lane_select, conj):
    """Exact per-lane products of a MAC op, on VLEN/16 lanes."""
    if op == 'vmac':
        return lanes(a, 16) * lanes(b, 16)
    if op == 'vmacs':
        return lanes(a, 16) * wrap_signed(np.int64(scalar), 16)
    if op == 'vmacb':
        vb = lanes(b, 16)
        return lanes(a, 16) * vb[lane_select % len(vb)]
    if op == 'vdot8':
        pa, pb = lanes(a, 8), lanes(b, 8)
        return pa[0::2] * pb[0::2] + pa[1::2] * pb[1::2]
    if op == 'vcmul':
        va, vb = lanes(a, 16), lanes(b, 16)
        ar, ai, br, bi = va[0::2], va[1::2], vb[0::2], vb[1::2]
        products = np.empty_like(va)
        if conj:
            products[0::2] = ar * br + ai * bi
            products[1::2] = ai * br - ar * bi
        else:
            products[0::2] = ar * br - ai * bi
            products[1::2] = ar * bi + ai * br
        return products
    raise ValueError(op)


def move_out(acc, shift, rnd, saturated):
    values = round_shift(acc, shift, rnd)
    if saturated:
        values = saturate(values, 16)
    return pack(values, 16)


def slice_out(acc, index):
    return pack((acc & ACC_MASK) >> np.int64(16 * index), 16)


def slice_in(acc, index, vector):
    unsigned = acc & ACC_MASK
    field = np.int64(0xFFFF) << np.int64(16 * index)
    unsigned = (unsigned & ~field) | (lanes(vector, 16, False) << np.int64(16 * index))
    return wrap_acc(unsigned)


# LOG FORMATS
def vector_hex(vector):
    return vector[::-1].tobytes().hex()


def lane_predicate_hex(bits):
    return np.packbits(bits.astype(np.uint8), bitorder='little')[::-1].tobytes().hex()


def acc_hex(acc):
    return ''.join(f'{int(value) & ACC_MASK:012x}' for value in acc[::-1])
