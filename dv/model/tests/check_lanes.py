import math
import random
from fractions import Fraction

import numpy as np

from dv.model import vector_ops as vo


# PLAIN INTEGER REFERENCES
def ref_round(x, n, rnd):
    exact = Fraction(x, 1 << n)
    low = math.floor(exact)
    rest = exact - low
    if rnd == vo.TRUNC or rest < Fraction(1, 2):
        return low
    if rest > Fraction(1, 2):
        return low + 1
    if rnd == vo.HALF_UP:
        return low + 1
    if rnd == vo.HALF_EVEN:
        return low + (low & 1)
    return low + 1 if x > 0 else low


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def vector_of(values, bits):
    data = b''.join((v & ((1 << bits) - 1)).to_bytes(bits // 8, 'little') for v in values)
    return np.frombuffer(data, dtype=np.uint8).copy()


def values_of(vector, bits, signed=True):
    raw = vector.tobytes()
    out = [int.from_bytes(raw[k:k + bits // 8], 'little') for k in range(0, len(raw), bits // 8)]
    return [to_signed(v, bits) for v in out] if signed else out


def interesting(bits, count, rng):
    top = 1 << (bits - 1)
    pool = [0, 1, -1, top - 1, -top, top // 2, -top // 2]
    return [rng.choice(pool) if rng.random() < 0.3 else rng.randrange(-top, top)
            for _ in range(count)]


# CHECKS
def check_shifts(rng):
    errors = []
    for etype in (vo.INT8, vo.INT16, vo.INT32, vo.CINT16):
        bits = vo.LANE_BITS[etype]
        lanes = 128 // bits
        for _ in range(60):
            values = interesting(bits, lanes, rng)
            vector = vector_of(values, bits)
            count = rng.choice([0, 1, 2, bits - 1, bits, bits + 1, 40, rng.randrange(0, 32)])
            for kind in (vo.SLL, vo.SLL_SAT, vo.SRL, vo.SRA):
                for rnd in ((0,) if kind in (vo.SLL, vo.SLL_SAT) else range(4)):
                    got = values_of(vo.vshift(vector, count, etype, kind, rnd), bits,
                                    signed=kind != vo.SRL)
                    if kind == vo.SLL:
                        want = [to_signed(v << count, bits) for v in values]
                    elif kind == vo.SLL_SAT:
                        want = [clamp(v << count, bits) for v in values]
                    elif kind == vo.SRL:
                        want = [ref_round(v & ((1 << bits) - 1), count, rnd) & ((1 << bits) - 1)
                                for v in values]
                    else:
                        want = [to_signed(ref_round(v, count, rnd), bits) for v in values]
                    if got != want:
                        errors.append(f'shift t={etype} kind={kind} rnd={rnd} n={count}: '
                                      f'{values} -> {got}, expected {want}')
                        return errors
    return errors


def check_varith(rng):
    errors = []
    for etype in (vo.INT8, vo.INT16, vo.INT32):
        bits = vo.LANE_BITS[etype]
        lanes = 128 // bits
        for _ in range(60):
            a, b = interesting(bits, lanes, rng), interesting(bits, lanes, rng)
            va, vb = vector_of(a, bits), vector_of(b, bits)
            mask = (1 << bits) - 1
            table = {
                vo.ADD: lambda x, y: x + y, vo.SUB: lambda x, y: x - y,
                vo.MIN: min, vo.MAX: max, vo.ABS: lambda x, y: abs(x),
                vo.NEG: lambda x, y: -x, vo.AVG: lambda x, y: (x + y + 1) // 2,
                vo.MINU: lambda x, y: min(x & mask, y & mask),
                vo.MAXU: lambda x, y: max(x & mask, y & mask),
            }
            for fn, reference in table.items():
                for saturated in ((False, True) if fn in vo.SATURATING else (False,)):
                    got = values_of(vo.varith(va, vb, etype, saturated, fn), bits)
                    exact = [reference(x, y) for x, y in zip(a, b)]
                    want = [clamp(v, bits) if saturated else to_signed(v, bits) for v in exact]
                    if got != want:
                        errors.append(f'varith t={etype} fn={fn} s={saturated}: {a} {b} -> '
                                      f'{got}, expected {want}')
                        return errors

    values = interesting(16, 8, rng)
    got = values_of(vo.varith(vector_of(values, 16), vector_of(values, 16), vo.CINT16, True,
                              vo.CONJ), 16)
    want = [v if k % 2 == 0 else clamp(-v, 16) for k, v in enumerate(values)]
    if got != want:
        errors.append(f'CONJ: {values} -> {got}, expected {want}')
    return errors


def check_mac(rng):
    errors = []
    for _ in range(40):
        a, b = interesting(16, 8, rng), interesting(16, 8, rng)
        va, vb = vector_of(a, 16), vector_of(b, 16)
        a8, b8 = values_of(va, 8), values_of(vb, 8)
        want = {
            'vmac': [x * y for x, y in zip(a, b)],
            'vdot8': [a8[2 * i] * b8[2 * i] + a8[2 * i + 1] * b8[2 * i + 1] for i in range(8)],
            'vmacb': [x * b[5] for x in a],
        }
        cmul, cmulj = [], []
        for i in range(0, 8, 2):
            z = complex(a[i], a[i + 1]) * complex(b[i], b[i + 1])
            zj = complex(a[i], a[i + 1]) * complex(b[i], -b[i + 1])
            cmul += [int(z.real), int(z.imag)]
            cmulj += [int(zj.real), int(zj.imag)]
        for op, expected in want.items():
            got = vo.mac_products(op, va, vb, 0, 13, 0).tolist()
            if got != expected:
                errors.append(f'{op}: {got}, expected {expected}')
        for conj, expected in ((0, cmul), (1, cmulj)):
            got = vo.mac_products('vcmul', va, vb, 0, 0, conj).tolist()
            if got != expected:
                errors.append(f'vcmul cj={conj}: {got}, expected {expected}')

        acc = [rng.randrange(-(1 << 47), 1 << 47) for _ in range(8)]
        shift, rnd = rng.randrange(0, 32), rng.randrange(4)
        for saturated in (False, True):
            got = values_of(vo.move_out(np.array(acc, dtype=np.int64), shift, rnd, saturated), 16)
            rounded = [ref_round(x, shift, rnd) for x in acc]
            expected = [clamp(v, 16) if saturated else to_signed(v, 16) for v in rounded]
            if got != expected:
                errors.append(f'VMOVA sh={shift} rnd={rnd} s={saturated}: {got}, '
                              f'expected {expected}')
        for index in range(3):
            part = values_of(vo.slice_out(np.array(acc, dtype=np.int64), index), 16, False)
            if part != [(x & ((1 << 48) - 1)) >> (16 * index) & 0xFFFF for x in acc]:
                errors.append(f'VACCR out slice {index}')
            back = vo.slice_in(np.zeros(8, dtype=np.int64), index, vector_of(part, 16))
            again = values_of(vo.slice_out(back, index), 16, False)
            if again != part:
                errors.append(f'VACCR in slice {index}')
    return errors


def run_checks():
    rng = random.Random(1)
    return {'lanes_shift': check_shifts(rng), 'lanes_varith': check_varith(rng),
            'lanes_mac': check_mac(rng)}
