#!/usr/bin/env python3
"""Write VALU test vectors whose expected values come from the reference model."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model import vector_ops as ops  # noqa: E402

MJ_VARITH, MJ_VARITHS, MJ_VSHI, MJ_VSHR, MJ_VCMP, MJ_VCMPS, MJ_VLOGIC = range(7)
CHECK_RESULT, CHECK_FLAGS = 1, 2
COUNT_LIMIT = 33

PLAIN_FNS = (ops.ADD, ops.SUB, ops.MIN, ops.MAX, ops.ABS, ops.NEG, ops.AVG, ops.MINU, ops.MAXU)
SATURATING_FNS = (ops.ADD, ops.SUB, ops.ABS, ops.NEG)
COMPLEX_FNS = (ops.ADD, ops.SUB, ops.NEG, ops.CONJ)


def edge_lanes(bits):
    top = 1 << (bits - 1)
    return [0, 1, 2, -1, -2, top - 1, top - 2, -top, -top + 1, top // 2, -top // 2, 3, -3]


class Source:
    """Operand vectors mixing random bytes with lanes at the type's edges."""

    def __init__(self, rng, nbytes):
        self.rng = rng
        self.nbytes = nbytes

    def vector(self, etype):
        bits = ops.LANE_BITS[etype]
        count = self.nbytes * 8 // bits
        style = self.rng.integers(4)
        if style == 0:
            return self.rng.integers(0, 256, self.nbytes, dtype=np.uint8)
        edges = edge_lanes(bits)
        values = self.rng.choice(edges, count)
        if style == 1:
            mixed = self.rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), count)
            keep = self.rng.integers(0, 2, count).astype(bool)
            values = np.where(keep, values, mixed)
        elif style == 2:
            # small lanes, so rounding ties and carries between bytes show up
            values = self.rng.integers(-70, 70, count) << self.rng.integers(0, bits - 6)
        return ops.pack(values, bits)

    def scalar(self):
        if self.rng.integers(2):
            return int(self.rng.integers(0, 1 << 32))
        bits = int(self.rng.choice([8, 16, 32]))
        edge = int(self.rng.choice(edge_lanes(bits)))
        high = int(self.rng.integers(0, 1 << 32)) & ~((1 << bits) - 1)
        return (high | (edge & ((1 << bits) - 1))) & 0xFFFFFFFF


def hex_vector(vector):
    return ops.vector_hex(vector)


def cases(rng, nbytes, rounds):
    source = Source(rng, nbytes)
    zero = np.zeros(nbytes, dtype=np.uint8)
    no_flags = np.zeros(nbytes, dtype=bool)
    for _ in range(rounds):
        for etype in range(4):
            a, b = source.vector(etype), source.vector(etype)
            if rng.integers(8) == 0:
                b = a.copy()
            fns = [(fn, 0) for fn in (COMPLEX_FNS if etype == ops.CINT16 else PLAIN_FNS)]
            fns += [(fn, 1) for fn in (COMPLEX_FNS if etype == ops.CINT16 else SATURATING_FNS)]
            for fn, sat in fns:
                body = (etype << 5) | (sat << 4) | fn
                yield MJ_VARITH, body, 0, a, b, ops.varith(a, b, etype, sat, fn), no_flags, CHECK_RESULT

            for fn in range(4):
                for sat in ((0, 1) if fn < 2 else (0,)):
                    if etype == ops.CINT16 and fn >= 2:
                        continue
                    scalar = source.scalar()
                    vb = ops.scalar_operand(scalar, etype, nbytes)
                    body = ((scalar & 1) << 5) | (etype << 3) | (sat << 2) | fn
                    expected = ops.varith_scalar(a, scalar, etype, sat, fn)
                    yield MJ_VARITHS, body, 0, a, vb, expected, no_flags, CHECK_RESULT

            for kind in range(4):
                for rnd in (range(4) if kind >= ops.SRL else (0,)):
                    immediate = int(rng.integers(32))
                    body = ((immediate & 1) << 6) | ((etype & 3) << 4) | (kind << 2) | rnd
                    expected = ops.vshift(a, immediate, etype, kind, rnd)
                    yield MJ_VSHI, body, immediate, a, zero, expected, no_flags, CHECK_RESULT
                    count = int(rng.choice([rng.integers(0, 40), rng.integers(0, 1 << 32)]))
                    body = ((count & 1) << 6) | ((etype & 3) << 4) | (kind << 2) | rnd
                    expected = ops.vshift(a, count, etype, kind, rnd)
                    yield MJ_VSHR, body, min(count, COUNT_LIMIT), a, zero, expected, no_flags, CHECK_RESULT

            for cond in range(8):
                body = (etype << 5) | cond
                yield MJ_VCMP, body, 0, a, b, zero, ops.vcompare(a, b, etype, cond), CHECK_FLAGS
                scalar = source.scalar()
                vb = ops.scalar_operand(scalar, etype, nbytes)
                body = ((scalar & 1) << 5) | (etype << 3) | cond
                yield MJ_VCMPS, body, 0, a, vb, zero, ops.vcompare(a, vb, etype, cond), CHECK_FLAGS

        a, b = source.vector(ops.INT8), source.vector(ops.INT32)
        for fn in range(5):
            yield MJ_VLOGIC, fn, 0, a, b, ops.vlogic(a, b, fn), no_flags, CHECK_RESULT


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--vlen', type=int, required=True)
    parser.add_argument('--rounds', type=int, default=200)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--output', type=Path, required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lines = []
    for major, body, count, a, b, result, flags, check in cases(rng, args.vlen // 8, args.rounds):
        flag_hex = ops.lane_predicate_hex(np.asarray(flags))
        lines.append(f'{major:x} {body:02x} {count:02x} {check:x} {hex_vector(a)} {hex_vector(b)} '
                     f'{hex_vector(result)} {flag_hex}\n')
    args.output.write_text(''.join(lines))


if __name__ == '__main__':
    main()
