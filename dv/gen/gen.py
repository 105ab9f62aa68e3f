#!/usr/bin/env python3
import argparse
import collections
import copy
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

if __package__ in (None, ''):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import isa, sy_model  # noqa: E402

BOOT = 0x1000

# REGISTER ROLES
DATA_REGS = list(range(20))                 # unknown values, random ops write these
SCALAR_PTRS = (20, 21)                      # scalar region
CROSS_SCALAR_PTR = 22
VECTOR_PTRS = (23, 24)                      # vector region, wraps past the DTCM top
CROSS_VECTOR_PTR = 25
AXI_PTR = 26
STRIDE_REG = 27
COUNT_REG = 28
TARGET_REG = 29
PRED_REG = 30                               # PRED image with the control predicates in place
SPARE_REG = 31
KNOWN_REGS = tuple(range(20, 32))
VALUE_REGS = tuple(r for r in KNOWN_REGS if r != TARGET_REG)  # branch targets are labels
DATA_PREDS = tuple(range(6))
FALSE_PRED, TRUE_PRED = 6, 7                # values always known to the generator
SCRATCH_V = 15

# DTCM REGIONS
SCALAR_BASE, SCALAR_BYTES = 0x5000, 0x1000
CROSS_BASE, CROSS_BYTES = 0x6000, 0x1000
VECTOR_LOW = 0x5000                         # vector bytes are [-VECTOR_TOP, VECTOR_LOW) mod DTCM
VECTOR_TOP = 0x4000
AXI_BASE, AXI_BYTES = 0x40000000, 0x1000

LAT_SALU, LAT_SLOAD, LAT_VALU, LAT_VMAC, LAT_VLOAD = 1, 3, 2, 4, 4
MARKS = ('scalar_load', 'scalar_store', 'vector_load', 'vector_store')
CONFLICTS = {'scalar_load': ('vector_store',), 'scalar_store': ('vector_load', 'vector_store'),
             'vector_load': ('scalar_store',), 'vector_store': ('scalar_load', 'scalar_store')}


class Retry(Exception):
    """The segment cannot be placed as drawn."""


class NoOperand(Exception):
    """No register is ready for an operand, so the op is dropped."""


# SCOREBOARD
@dataclass
class State:
    t: int = 0                                          # scalar packets executed
    u: int = 0                                          # vector packets executed
    sready: list = field(default_factory=lambda: [0] * 32)
    pready: list = field(default_factory=lambda: [0] * 8)
    vready: list = field(default_factory=lambda: [0] * 16)
    lpready: list = field(default_factory=lambda: [0] * 8)
    vw: list = field(default_factory=lambda: [False] * 16)
    lpw: list = field(default_factory=lambda: [False] * 8)
    accw: list = field(default_factory=lambda: [[False] * 3 for _ in range(8)])
    kval: dict = field(default_factory=lambda: {r: 0 for r in KNOWN_REGS})
    pknown: list = field(default_factory=lambda: [0] * 8)
    vext_ok: list = field(default_factory=lambda: [False] * 16)
    marks: dict = None


@dataclass
class Planned:
    word: object
    unit: str
    vector: bool = False
    certain: bool = True
    never: bool = False
    writes: list = field(default_factory=list)      # (kind, idx, latency)
    known: dict = field(default_factory=dict)       # known register -> value
    pknown: dict = field(default_factory=dict)      # predicate -> known value
    marks: list = field(default_factory=list)       # (mark, span)
    store: object = None
    salu_dest: tuple = None
    new_guard: bool = False
    sync: tuple = None
    acc: tuple = None                               # (ac, slices) written


class Packet:
    """Ops chosen for one packet, checked against the state at packet start."""

    def __init__(self):
        self.ops = []
        self.dests = set()

    def add(self, op):
        if op is None:
            return None
        self.ops.append(op)
        for kind, idx, _ in op.writes:
            self.dests.add((kind, idx))
        return op

    def units(self, unit):
        return sum(op.unit == unit for op in self.ops)

    def salu_writers(self, kind):
        """Registers that a SALU op of the packet writes, usable as .new sources."""
        salu = [op for op in self.ops if op.unit == 'salu' and op.salu_dest
                and op.salu_dest[0] == kind]
        tainted = {op.salu_dest[1] for op in salu if op.new_guard}
        return [op.salu_dest[1] for op in salu if op.salu_dest[1] not in tainted]

    def stores(self):
        return [op.store for op in self.ops if op.store is not None and not op.never]

    def has_sync(self):
        return any(op.sync for op in self.ops)


# GENERATOR
class Generator:
    def __init__(self, params, seed, packets=300, check_segments=False):
        self.params = params
        self.issue_w = params['issue_w']
        self.vbytes = params['vlen'] // 8
        self.n_salu = params['n_salu']
        self.dtcm_bytes = params['dtcm_bytes']
        self.itcm_bytes = params['itcm_bytes']
        self.rng = random.Random(seed)
        self.target_packets = packets
        self.check_segments = check_segments

        self.state = State()
        self.state.marks = {name: np.zeros(self.dtcm_bytes, dtype=bool) for name in MARKS}
        self.items = []           # (address, ops)
        self.labels = {}
        self.addr = BOOT
        self.limit = None         # (t, u) by which every write must land, inside loop bodies
        self.in_loop = 0
        self.in_delay = 0
        self.protected = set()
        self.label_count = 0
        self.prefer_new = False
        self.data = {}
        self.loop_fields = []

    # RANDOM HELPERS
    def chance(self, p):
        return self.rng.random() < p

    def pick(self, items):
        items = list(items)
        return self.rng.choice(items) if items else None

    def new_label(self, stem):
        self.label_count += 1
        return f'{stem}_{self.label_count}'

    # READINESS
    def rok(self, r):
        return self.state.sready[r] <= self.state.t

    def pok(self, p):
        return self.state.pready[p] <= self.state.t

    def vok(self, v):
        return self.state.vready[v] <= self.state.u and self.state.vw[v]

    def lpok(self, lp):
        return self.state.lpready[lp] <= self.state.u and self.state.lpw[lp]

    def can_write(self, pk, kind, idx, latency):
        if (kind, idx) in pk.dests:
            return False
        st = self.state
        if kind in ('r', 'p'):
            now, ready = st.t, (st.sready if kind == 'r' else st.pready)[idx]
        else:
            now, ready = st.u, (st.vready if kind == 'v' else st.lpready)[idx]
            if kind == 'v' and idx in self.protected:
                return False
        land = now + latency
        if ready > now and land <= ready:
            return False
        if self.limit is not None:
            if land > (self.limit[0] if kind in ('r', 'p') else self.limit[1]):
                return False
        return True

    def ready_regs(self, regs=range(32)):
        return [r for r in regs if self.rok(r)]

    def ready_vregs(self):
        return [v for v in range(16) if self.vok(v)]

    def writable(self, pk, kind, regs, latency):
        return [r for r in regs if self.can_write(pk, kind, r, latency)]

    # GUARDS
    def guard(self, pk):
        """A guard and whether the op surely runs or surely does not."""
        if self.chance(0.68):
            return None, True, False
        if self.chance(0.8):
            pred = self.pick([p for p in range(8) if self.pok(p)])
            if pred is None:
                return None, True, False
            negate = self.chance(0.5)
            known = self.state.pknown[pred]
            g = ('!p' if negate else 'p', pred)
            if known is None:
                return g, False, False
            passes = bool(known) ^ negate
            return g, passes, not passes
        producers = [p for p in pk.salu_writers('p') if self.pok(p)]
        if not producers:
            return None, True, False
        return ('!p.new' if self.chance(0.5) else 'p.new', self.pick(producers)), False, False

    def scalar_source(self, pk):
        """A scalar source register and its .new flag."""
        if self.prefer_new or self.chance(0.3):
            producers = [r for r in pk.salu_writers('r') if self.rok(r)]
            if producers:
                return self.pick(producers), True
        ready = self.ready_regs()
        if not ready:
            raise NoOperand()
        return self.pick(ready), False

    # MEMORY SPANS
    def vector_span(self, base, esize=None, stride=None):
        if stride is None:
            offsets = np.arange(self.vbytes, dtype=np.int64)
        else:
            starts = stride * np.arange(self.vbytes // esize, dtype=np.int64)
            offsets = (starts[:, None] + np.arange(esize)).reshape(-1)
        return (base + offsets) % self.dtcm_bytes

    def in_vector_region(self, span):
        return bool(np.all((span + VECTOR_TOP) % self.dtcm_bytes < VECTOR_TOP + VECTOR_LOW))

    def in_cross(self, span):
        return bool(np.all((span >= CROSS_BASE) & (span < CROSS_BASE + CROSS_BYTES)))

    def access_ok(self, pk, span, mark, store):
        cross = self.in_cross(span)
        if mark.startswith('vector'):
            if not (self.in_vector_region(span) or cross):
                return False
        if cross and self.in_loop:
            return False
        for other in CONFLICTS[mark]:
            if self.state.marks[other][span].any():
                return False
        for op in pk.ops:
            for other, other_span in op.marks:
                if other in CONFLICTS[mark] and np.intersect1d(other_span, span).size:
                    return False
        if store:
            for other in pk.stores():
                if np.intersect1d(other, span).size:
                    return False
        return True

    # SALU OPS
    def op_salu(self, pk):
        g, certain, never = self.guard(pk)
        kind = self.rng.choices(['alu', 'cmp', 'plog', 'addi', 'andi', 'shi', 'cmpi', 'movk',
                                 'mvkh', 'known'], [6, 3, 2, 3, 2, 2, 3, 2, 1, 2])[0]
        ready = self.ready_regs()
        if kind == 'known':
            return self.op_known_update(pk)
        if kind in ('cmp', 'plog', 'cmpi'):
            pd = self.pick(self.writable(pk, 'p', DATA_PREDS, LAT_SALU))
            if pd is None:
                return None
            if kind == 'cmp':
                word = isa.cmp(pd, self.pick(ready), self.pick(ready), self.rng.randrange(8), g=g)
            elif kind == 'cmpi':
                word = isa.cmpi(pd, self.pick(ready), self.rng.randrange(-128, 128),
                                self.rng.randrange(8), g=g)
            else:
                preds = [p for p in range(8) if self.pok(p)]
                if not preds:
                    return None
                fn = self.rng.randrange(6)
                pb = 0 if fn >= 4 else self.pick(preds)
                word = isa.plog(pd, self.pick(preds), pb, fn, g=g)
            op = Planned(word, 'salu', certain=certain, never=never,
                         writes=[('p', pd, LAT_SALU)], salu_dest=('p', pd), new_guard=bool(
                             g and g[0].endswith('.new')))
            op.pknown = {pd: None}
            return op
        rd = self.pick(self.writable(pk, 'r', DATA_REGS, LAT_SALU))
        if rd is None:
            return None
        if kind == 'alu':
            fn = self.rng.randrange(15)
            word = isa.alu(rd, self.pick(ready), 0 if fn == 14 else self.pick(ready), fn, g=g)
        elif kind == 'addi':
            word = isa.addi(rd, self.pick(ready), self.rng.randrange(-256, 256), g=g)
        elif kind == 'andi':
            word = isa.andi(rd, self.pick(ready), self.rng.randrange(-256, 256), g=g)
        elif kind == 'shi':
            word = isa.shi(rd, self.pick(ready), self.rng.randrange(3), self.rng.randrange(32), g=g)
        elif kind == 'movk':
            word = isa.movk(rd, self.rng.randrange(-0x8000, 0x8000), g=g)
        else:
            if not self.rok(rd):
                return None
            word = isa.mvkh(rd, self.rng.randrange(0x10000), g=g)
        return Planned(word, 'salu', certain=certain, never=never, writes=[('r', rd, LAT_SALU)],
                       salu_dest=('r', rd), new_guard=bool(g and g[0].endswith('.new')))

    def pointer_value(self, reg):
        if reg in SCALAR_PTRS:
            return SCALAR_BASE + 4 * self.rng.randrange(SCALAR_BYTES // 4 - 64) + 128
        if reg == CROSS_SCALAR_PTR or reg == CROSS_VECTOR_PTR:
            return CROSS_BASE + self.rng.randrange(CROSS_BYTES - 2 * self.vbytes - 256) + 128
        if reg in VECTOR_PTRS:
            if self.chance(0.3):
                return -self.rng.randrange(1, self.vbytes)
            return self.rng.randrange(-VECTOR_TOP + 0x1400, VECTOR_LOW - 0x1400)
        if reg == STRIDE_REG:
            limit = max(1, 0xC00 // self.vbytes)
            value = self.rng.randrange(1, limit + 1) * self.pick((1, -1))
            return value if self.chance(0.9) else self.pick((0, 1, 2, 4))
        if reg == COUNT_REG:
            return self.rng.randrange(0, 5)
        return self.rng.randrange(-0x8000, 0x8000)

    def op_known_update(self, pk):
        """Moves a known register to a new known value in one op."""
        if self.in_loop:
            return None
        movable = SCALAR_PTRS + VECTOR_PTRS + (CROSS_SCALAR_PTR, CROSS_VECTOR_PTR, STRIDE_REG,
                                               SPARE_REG)
        reg = self.pick([r for r in movable if self.can_write(pk, 'r', r, LAT_SALU)])
        if reg is None:
            return None
        value = self.pointer_value(reg)
        old = self.state.kval[reg]
        if self.rok(reg) and -256 <= value - sy_model.signed32(old) < 256 and self.chance(0.7):
            word = isa.addi(reg, reg, value - sy_model.signed32(old))
        elif self.rok(reg) and self.chance(0.3) and -256 <= value < 256:
            other = self.pick([r for r in VALUE_REGS if self.rok(r)])
            delta = value - sy_model.signed32(self.state.kval[other])
            if not -256 <= delta < 256:
                word = isa.movk(reg, value)
            else:
                word = isa.addi(reg, other, delta)
        else:
            word = isa.movk(reg, value)
        return Planned(word, 'salu', writes=[('r', reg, LAT_SALU)], salu_dest=('r', reg),
                       known={reg: value & 0xFFFFFFFF})

    def op_known_pred(self, pk):
        """CMPI on a known register into a control predicate."""
        pred = self.pick([p for p in (FALSE_PRED, TRUE_PRED)
                          if self.can_write(pk, 'p', p, LAT_SALU)])
        reg = self.pick([r for r in VALUE_REGS if self.rok(r)])
        if pred is None or reg is None:
            return None
        imm = self.rng.randrange(-128, 128)
        cond = self.rng.randrange(8)
        value = sy_model.compare(self.state.kval[reg], imm & 0xFFFFFFFF, cond)
        return Planned(isa.cmpi(pred, reg, imm, cond), 'salu', writes=[('p', pred, LAT_SALU)],
                       salu_dest=('p', pred), pknown={pred: value})

    # CONTROL OPS
    def op_ctl(self, pk):
        choice = self.rng.choices(['nop', 'mvc_from', 'mvc_to', 'sync'],
                                  [2, 3, 2, 2])[0]
        g, certain, never = self.guard(pk)
        if choice == 'mvc_from':
            rd = self.pick(self.writable(pk, 'r', DATA_REGS, LAT_SALU))
            if rd is None:
                return None
            crs = ['csr', 'ier', 'istp', 'irp', 'nrp', 'epc', 'ecause', 'eaddr', 'lc0', 'ls0',
                   'le0', 'lc1', 'ls1', 'le1', 'ebt', 'ebd']
            if all(self.pok(p) for p in range(8)):
                crs.append('pred')
            return Planned(isa.mvc_from(rd, self.pick(crs), g=g), 'ctl', certain=certain,
                           never=never, writes=[('r', rd, LAT_SALU)])
        if choice == 'mvc_to':
            if self.chance(0.3) and self.rok(PRED_REG) and certain and not self.in_loop:
                if not all(self.can_write(pk, 'p', p, LAT_SALU) for p in range(8)):
                    return None
                image = self.state.kval[PRED_REG]
                op = Planned(isa.mvc_to('pred', PRED_REG, g=g), 'ctl',
                             writes=[('p', p, LAT_SALU) for p in range(8)])
                op.pknown = {p: image >> p & 1 for p in range(8)}
                return op
            source = self.pick(self.ready_regs())
            cr = self.pick(['irp', 'nrp', 'epc', 'ecause', 'eaddr', 'ebt', 'ebd'])
            return Planned(isa.mvc_to(cr, source, g=g), 'ctl', certain=certain, never=never)
        if choice == 'sync':
            if self.in_delay or g is not None:
                return None
            mask = self.rng.getrandbits(16) if self.chance(0.7) else 0xFFFF
            return self.op_sync(mask, self.chance(0.5))
        return Planned(isa.nop(), 'ctl')

    def op_sync(self, mask, m):
        return Planned(isa.sync(mask, m=m), 'ctl', sync=(mask, m))

    # SCALAR MEMORY
    def op_sls(self, pk):
        if self.in_delay == 3:
            return self.op_vext(pk)
        kind = self.rng.choices(['ld', 'st', 'vext'], [4, 3, 2])[0]
        if kind == 'vext':
            return self.op_vext(pk)
        return self.op_scalar_access(pk, kind == 'st')

    def op_vext(self, pk, vs=None):
        if pk.has_sync():
            return None
        if vs is None:
            vs = self.pick([v for v in range(16) if self.state.vext_ok[v] and self.state.vw[v]])
        elif not (self.state.vext_ok[vs] and self.state.vw[vs]):
            return None
        rd = self.pick(self.writable(pk, 'r', DATA_REGS, LAT_SLOAD))
        rb = self.pick(self.ready_regs())
        if vs is None or rd is None:
            return None
        g, certain, never = self.guard(pk)
        if self.in_loop:
            self.protected.add(vs)
        return Planned(isa.vext(rd, vs, rb, self.rng.randrange(3), z=self.chance(0.5), g=g), 'sls',
                       certain=certain, never=never, writes=[('r', rd, LAT_SLOAD)])

    def op_scalar_access(self, pk, store, ptrs=None):
        g, certain, never = self.guard(pk)
        ptrs = ptrs or (SCALAR_PTRS + (CROSS_SCALAR_PTR, AXI_PTR))
        ra = self.pick([r for r in ptrs if self.rok(r)])
        if ra is None:
            return None
        base = self.state.kval[ra]
        size_code = self.pick([code for code in range(3) if base % (1 << code) == 0])
        size = 1 << size_code
        pi = certain and not never and not self.in_loop and self.chance(0.35) \
            and self.can_write(pk, 'r', ra, LAT_SALU)
        off = self.rng.randrange(-16, 16)
        address = base if pi else base + off * size
        post = base + off * size
        if ra == AXI_PTR:
            low, high = AXI_BASE, AXI_BASE + AXI_BYTES
        elif ra == CROSS_SCALAR_PTR:
            low, high = CROSS_BASE, CROSS_BASE + CROSS_BYTES
        else:
            low, high = SCALAR_BASE, SCALAR_BASE + SCALAR_BYTES
        if not (low <= address and address + size <= high):
            return None
        if pi and not low + 64 <= post < high - 64:
            return None
        span = None if ra == AXI_PTR else np.arange(address, address + size, dtype=np.int64)
        mark = 'scalar_store' if store else 'scalar_load'
        if span is not None and not self.access_ok(pk, span, mark, store):
            return None
        writes = []
        if pi:
            writes.append(('r', ra, LAT_SALU))
        if store:
            rs, new = self.scalar_source(pk)
            if rs is None:
                return None
            word = isa.st(rs, ra, off, size=size_code, pi=pi, n=new, g=g)
        else:
            rd = self.pick(self.writable(pk, 'r', DATA_REGS, LAT_SLOAD))
            if rd is None:
                return None
            writes.append(('r', rd, LAT_SLOAD))
            word = isa.ld(rd, ra, off, size=size_code, z=self.chance(0.5), pi=pi, g=g)
        op = Planned(word, 'sls', certain=certain, never=never, writes=writes)
        if pi:
            op.known = {ra: post & 0xFFFFFFFF}
        if span is not None:
            op.marks = [(mark, span)]
            if store:
                op.store = span
        return op

    # VECTOR ALU AND PERMUTE
    def op_valu(self, pk):
        g, certain, never = self.guard(pk)
        vregs = self.ready_vregs()
        if not vregs:
            return None
        lps = [lp for lp in range(8) if self.lpok(lp)]
        kind = self.rng.choices(['varith', 'variths', 'vshi', 'vshr', 'vcmp', 'vcmps', 'vlogic',
                                 'vsel', 'vbcst', 'vshuf', 'vwin', 'vlpmov', 'vlplog'],
                                [6, 3, 3, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2])[0]
        t = self.rng.randrange(4)
        va, vb = self.pick(vregs), self.pick(vregs)
        if kind in ('vcmp', 'vcmps', 'vlplog') or (kind == 'vlpmov' and self.chance(0.5)):
            lpd = self.pick(self.writable(pk, 'lp', range(8), LAT_VALU))
            if lpd is None:
                return None
            if kind == 'vcmp':
                word = isa.vcmp(lpd, va, vb, t, self.rng.randrange(8), g=g)
            elif kind == 'vcmps':
                rs, new = self.scalar_source(pk)
                if rs is None:
                    return None
                word = isa.vcmps(lpd, va, rs, t, self.rng.randrange(8), n=new, g=g)
            elif kind == 'vlplog':
                if not lps:
                    return None
                fn = self.rng.randrange(6)
                word = isa.vlplog(lpd, self.pick(lps), 0 if fn >= 4 else self.pick(lps), fn, g=g)
            else:
                word = isa.vlpmov(1, va, lpd, g=g)
            return Planned(word, 'valu', vector=True, certain=certain, never=never,
                           writes=[('lp', lpd, LAT_VALU)])

        vd = self.pick(self.writable(pk, 'v', range(16), LAT_VALU))
        if vd is None:
            return None
        if kind == 'varith':
            if t == 3:
                fn = self.pick((0, 1, 5, 7))
            else:
                fn = self.pick((0, 1, 2, 3, 4, 5, 6, 8, 9))
            s = fn in (0, 1, 4, 5, 7) and self.chance(0.5)
            word = isa.varith(vd, va, vb, t, s, fn, g=g)
        elif kind == 'variths':
            rs, new = self.scalar_source(pk)
            fn = self.pick((0, 1)) if t == 3 else self.rng.randrange(4)
            s = fn in (0, 1) and self.chance(0.5)
            word = isa.variths(vd, va, rs, t, s, fn, n=new, g=g)
        elif kind in ('vshi', 'vshr'):
            shift_kind = self.rng.randrange(4)
            rnd = self.rng.randrange(4) if shift_kind >= 2 else 0
            if kind == 'vshi':
                word = isa.vshi(vd, va, self.rng.randrange(32), t, shift_kind, rnd, g=g)
            else:
                word = isa.vshr(vd, va, self.pick(self.ready_regs()), t, shift_kind, rnd, g=g)
        elif kind == 'vlogic':
            fn = self.rng.randrange(5)
            word = isa.vlogic(vd, va, va if fn == 4 else vb, fn, g=g)
        elif kind == 'vsel':
            if not lps:
                return None
            word = isa.vsel(vd, va, vb, self.pick(lps), g=g)
        elif kind == 'vbcst':
            rs, new = self.scalar_source(pk)
            word = isa.vbcst(vd, rs, t, n=new, g=g)
        elif kind == 'vshuf':
            word = isa.vshuf(vd, va, vb, t, g=g)
        elif kind == 'vwin':
            rs, new = self.scalar_source(pk)
            word = isa.vwin(vd, va, vb, rs, n=new, g=g)
        else:
            if not lps:
                return None
            word = isa.vlpmov(0, vd, self.pick(lps), g=g)
        return Planned(word, 'valu', vector=True, certain=certain, never=never,
                       writes=[('v', vd, LAT_VALU)])

    # VECTOR MAC
    def op_vmac(self, pk):
        g, certain, never = self.guard(pk)
        vregs = self.ready_vregs()
        if not vregs:
            return None
        acc = self.state.accw
        kind = self.rng.choices(['vmac', 'vmacs', 'vmacb', 'vdot8', 'vcmul', 'vmova', 'vaccr_out',
                                 'vaccr_in'], [3, 2, 2, 2, 2, 3, 1, 1])[0]
        va, vb = self.pick(vregs), self.pick(vregs)
        full = [a for a in range(8) if all(acc[a])]
        if kind == 'vmova':
            vd = self.pick(self.writable(pk, 'v', range(16), LAT_VMAC))
            ac = self.pick(full)
            if vd is None or ac is None:
                return None
            clr = self.chance(0.4)
            word = isa.vmova(vd, ac, self.rng.randrange(32), self.rng.randrange(4),
                             s=self.chance(0.5), clr=clr, g=g)
            return Planned(word, 'vmac', vector=True, certain=certain, never=never,
                           writes=[('v', vd, LAT_VMAC)], acc=(ac, (0, 1, 2)) if clr else None)
        if kind == 'vaccr_out':
            vd = self.pick(self.writable(pk, 'v', range(16), LAT_VMAC))
            choices = [(a, s) for a in range(8) for s in range(3) if acc[a][s]]
            if vd is None or not choices:
                return None
            ac, piece = self.pick(choices)
            return Planned(isa.vaccr(0, vd, ac, piece, g=g), 'vmac', vector=True, certain=certain,
                           never=never, writes=[('v', vd, LAT_VMAC)])
        if kind == 'vaccr_in':
            ac, piece = self.rng.randrange(8), self.rng.randrange(3)
            return Planned(isa.vaccr(1, va, ac, piece, g=g), 'vmac', vector=True, certain=certain,
                           never=never, acc=(ac, (piece,)))
        ow = self.chance(0.35) or not full
        ac = self.rng.randrange(8) if ow else self.pick(full)
        if kind == 'vmac':
            word = isa.vmac(ac, va, vb, ow=ow, g=g)
        elif kind == 'vmacs':
            rs, new = self.scalar_source(pk)
            word = isa.vmacs(ac, va, rs, ow=ow, n=new, g=g)
        elif kind == 'vmacb':
            rs, new = self.scalar_source(pk)
            word = isa.vmacb(ac, va, vb, rs, ow=ow, n=new, g=g)
        elif kind == 'vdot8':
            word = isa.vdot8(ac, va, vb, ow=ow, g=g)
        else:
            word = isa.vcmul(ac, va, vb, ow=ow, cj=self.chance(0.5), g=g)
        return Planned(word, 'vmac', vector=True, certain=certain, never=never,
                       acc=(ac, (0, 1, 2)))

    def op_vector_filler(self, pk):
        """A vector op with no register write, to make a vector packet."""
        vregs = self.ready_vregs()
        if pk.units('vmac') == 0 and vregs:
            return Planned(isa.vmac(7, self.pick(vregs), self.pick(vregs), ow=True), 'vmac',
                           vector=True, acc=(7, (0, 1, 2)))
        if pk.units('valu') == 0:
            pred = FALSE_PRED if self.state.pknown[FALSE_PRED] == 0 else TRUE_PRED
            negate = self.state.pknown[pred] == 1
            g = ('!p' if negate else 'p', pred)
            if self.pok(pred) and self.state.pknown[pred] is not None:
                return Planned(isa.vbcst(SCRATCH_V, 0, 0, g=g), 'valu', vector=True,
                               certain=False, never=True)
        return None

    # VECTOR MEMORY
    def op_vls(self, pk, ptrs=None):
        g, certain, never = self.guard(pk)
        kind = self.rng.choices(['vld', 'vst', 'vlds', 'vsts', 'vstm'], [4, 3, 2, 2, 2])[0]
        store = kind in ('vst', 'vsts', 'vstm')
        ptrs = ptrs or (VECTOR_PTRS + (CROSS_VECTOR_PTR,))
        ra = self.pick([r for r in ptrs if self.rok(r)])
        if ra is None:
            return None
        base = sy_model.signed32(self.state.kval[ra])
        e = self.rng.randrange(3)
        esize = 1 << e
        vs = None
        if store:
            vs = self.pick(self.ready_vregs())
            if vs is None:
                return None
        writes, known = [], {}
        if kind in ('vlds', 'vsts'):
            if not self.rok(STRIDE_REG):
                return None
            stride = sy_model.signed32(self.state.kval[STRIDE_REG])
            if kind == 'vsts' and abs(stride) < esize:
                return None
            span = self.vector_span(base, esize, stride)
            word = (isa.vsts(vs, ra, STRIDE_REG, e, g=g) if store else None)
        else:
            off_bits = 4 if kind == 'vstm' else 7
            off = self.rng.randrange(-(1 << (off_bits - 1)), 1 << (off_bits - 1))
            pi = certain and not never and not self.in_loop and self.chance(0.35) \
                and self.can_write(pk, 'r', ra, LAT_SALU)
            address = base if pi else base + off * esize
            span = self.vector_span(address)
            if pi:
                post = base + off * esize
                writes.append(('r', ra, LAT_SALU))
                known = {ra: post & 0xFFFFFFFF}
                if ra == CROSS_VECTOR_PTR:
                    top = CROSS_BASE + CROSS_BYTES - 2 * self.vbytes - 64
                    if not CROSS_BASE + 64 <= post < top:
                        return None
                elif not -VECTOR_TOP + 0x800 <= post < VECTOR_LOW - 0x800:
                    return None
        mark = 'vector_store' if store else 'vector_load'
        if not self.access_ok(pk, span, mark, store):
            return None

        if kind in ('vld', 'vlds'):
            vd = self.pick(self.writable(pk, 'v', range(16), LAT_VLOAD))
            if vd is None:
                return None
            writes.append(('v', vd, LAT_VLOAD))
            if kind == 'vld':
                word = isa.vld(vd, ra, off, e, pi=pi, g=g)
            else:
                word = isa.vlds(vd, ra, STRIDE_REG, e, g=g)
        elif kind == 'vst':
            word = isa.vst(vs, ra, off, e, pi=pi, g=g)
        elif kind == 'vstm':
            lp = self.pick([lp for lp in range(8) if self.lpok(lp)])
            if lp is None:
                return None
            word = isa.vstm(vs, ra, lp, off, e, pi=pi, g=g)
        for kind_, idx, _ in writes:
            if (kind_, idx) in pk.dests:
                return None
        op = Planned(word, 'vls', vector=True, certain=certain, never=never, writes=writes,
                     known=known, marks=[(mark, span)])
        if store:
            op.store = span
        return op

    # PACKETS
    def fill(self, pk, vector=None, ctl=True, sls=True):
        """Random ops into pk, at most ISSUE_W in all."""
        count = self.rng.randint(1, self.issue_w)
        builders = {'salu': self.op_salu, 'ctl': self.op_ctl, 'sls': self.op_sls,
                    'valu': self.op_valu, 'vmac': self.op_vmac, 'vls': self.op_vls}
        limits = {'salu': self.n_salu, 'ctl': 1 if ctl else 0, 'sls': 1 if sls else 0,
                  'valu': 1, 'vmac': 1, 'vls': 2}
        if vector is False:
            limits.update(valu=0, vmac=0, vls=0)
        weights = {'salu': 5, 'ctl': 1, 'sls': 3, 'valu': 4, 'vmac': 3, 'vls': 3}
        order = ['salu', 'ctl', 'sls', 'valu', 'vmac', 'vls']
        wanted = []
        for _ in range(count * 2):
            if len(wanted) >= count - len(pk.ops):
                break
            unit = self.rng.choices(order, [weights[u] for u in order])[0]
            if wanted.count(unit) + pk.units(unit) < limits[unit]:
                wanted.append(unit)
        wanted.sort(key=order.index)
        for unit in wanted:
            if len(pk.ops) >= self.issue_w:
                break
            try:
                pk.add(builders[unit](pk))
            except (NoOperand, TypeError):
                continue
        if vector and not any(op.vector for op in pk.ops) and len(pk.ops) < self.issue_w:
            pk.add(self.op_vector_filler(pk))
        if vector and not any(op.vector for op in pk.ops):
            raise Retry('no vector op fits')
        return pk

    def emit(self, pk, label=None):
        """Places the packet, then advances the scoreboard over it."""
        if not pk.ops:
            pk.add(Planned(isa.nop(), 'ctl'))
        if len(pk.ops) > self.issue_w:
            raise Retry('packet too long')
        ops = list(pk.ops)
        self.rng.shuffle(ops)
        words = isa.packet([op.word for op in ops])
        if label:
            self.labels[label] = self.addr
        address = self.addr
        self.items.append((address, words))
        self.addr += 4 * len(words)
        self.commit(pk)
        return address

    def commit(self, pk):
        st = self.state
        vector = any(op.vector for op in pk.ops)
        for op in pk.ops:
            if op.sync:
                mask, memory = op.sync
                for v in range(16):
                    if mask >> v & 1:
                        st.vready[v] = min(st.vready[v], st.u)
                        st.vext_ok[v] = True
                if memory:
                    for marks in st.marks.values():
                        marks[:] = False
        for op in pk.ops:
            if op.never:
                continue
            for kind, idx, latency in op.writes:
                if kind == 'r':
                    st.sready[idx] = max(st.sready[idx], st.t + latency)
                elif kind == 'p':
                    st.pready[idx] = max(st.pready[idx], st.t + latency)
                elif kind == 'v':
                    st.vready[idx] = max(st.vready[idx], st.u + latency)
                    st.vext_ok[idx] = False
                    if op.certain:
                        st.vw[idx] = True
                else:
                    st.lpready[idx] = max(st.lpready[idx], st.u + latency)
                    if op.certain:
                        st.lpw[idx] = True
            for mark, span in op.marks:
                st.marks[mark][span] = True
            if op.certain:
                st.kval.update(op.known)
                if op.acc:
                    for piece in op.acc[1]:
                        st.accw[op.acc[0]][piece] = True
                for pred, value in op.pknown.items():
                    st.pknown[pred] = value
            else:
                for pred in op.pknown:
                    st.pknown[pred] = None
        st.t += 1
        if vector:
            st.u += 1

    def packet(self, vector=None, ctl=True, sls=True, label=None, extra=()):
        pk = Packet()
        for op in extra:
            pk.add(op)
        self.fill(pk, vector, ctl, sls)
        return self.emit(pk, label)

    # SEGMENTS
    def seg_straight(self):
        for _ in range(self.rng.randint(1, 6)):
            self.packet()

    def seg_known(self):
        pk = Packet()
        pk.add(self.op_known_update(pk) if self.chance(0.6) else self.op_known_pred(pk))
        self.fill(pk)
        self.emit(pk)

    def seg_sync_vext(self):
        written = [v for v in range(16) if self.state.vw[v]]
        chosen = self.rng.sample(written, min(len(written), self.rng.randint(1, 3)))
        mask = sum(1 << v for v in chosen)
        if self.chance(0.3):
            mask |= self.rng.getrandbits(16)
        pk = Packet()
        pk.add(self.op_sync(mask, self.chance(0.5)))
        self.fill(pk, ctl=False, sls=False)
        self.emit(pk)
        for vs in chosen:
            pk = Packet()
            pk.add(self.op_vext(pk, vs))
            self.fill(pk, sls=False)
            self.emit(pk)

    def seg_exchange(self):
        """Bytes passed from a vector store to scalar loads or back, across SYNC with m."""
        st = self.state
        if not (self.rok(CROSS_VECTOR_PTR) and self.rok(CROSS_SCALAR_PTR)):
            self.packet()
            return
        pk = Packet()
        pk.add(Planned(isa.sync(0, m=True), 'ctl', sync=(0, True)))
        self.fill(pk, ctl=False)
        self.emit(pk)
        base = st.kval[CROSS_VECTOR_PTR]
        delta = self.rng.randrange(0, max(1, min(self.vbytes, 256)) - 8) & ~7
        pk = Packet()
        op = self.op_known_set(pk, CROSS_SCALAR_PTR, base + delta)
        if op is None:
            raise Retry('cross pointer busy')
        pk.add(op)
        to_scalar = self.chance(0.5)
        if to_scalar:
            vs = self.pick(self.ready_vregs())
            if vs is None:
                raise Retry('no vector to store')
            span = self.vector_span(base)
            if not self.access_ok(pk, span, 'vector_store', True):
                raise Retry('cross store')
            pk.add(Planned(isa.vst(vs, CROSS_VECTOR_PTR, 0), 'vls', vector=True,
                           marks=[('vector_store', span)], store=span))
        self.fill(pk)
        self.emit(pk)
        self.emit(self.fill(self.with_op(self.op_sync(0, True)), ctl=False))
        for _ in range(self.rng.randint(1, 3)):
            pk = Packet()
            pk.add(self.op_scalar_access(pk, not to_scalar, (CROSS_SCALAR_PTR,)))
            self.fill(pk, sls=False)
            self.emit(pk)
        if not to_scalar:
            self.emit(self.fill(self.with_op(self.op_sync(0, True)), ctl=False))
            pk = Packet()
            vd = self.pick(self.writable(pk, 'v', range(16), LAT_VLOAD))
            span = self.vector_span(base)
            if vd is not None and self.access_ok(pk, span, 'vector_load', False):
                pk.add(Planned(isa.vld(vd, CROSS_VECTOR_PTR, 0), 'vls', vector=True,
                               writes=[('v', vd, LAT_VLOAD)], marks=[('vector_load', span)]))
            self.fill(pk)
            self.emit(pk)

    def with_op(self, op):
        pk = Packet()
        pk.add(op)
        return pk

    def op_known_set(self, pk, reg, value):
        if not self.can_write(pk, 'r', reg, LAT_SALU):
            return None
        value = sy_model.signed32(value)
        if not -0x8000 <= value < 0x8000:
            return None
        return Planned(isa.movk(reg, value), 'salu', writes=[('r', reg, LAT_SALU)],
                       salu_dest=('r', reg), known={reg: value & 0xFFFFFFFF})

    def seg_wrap(self):
        """A vector pointer just below the DTCM top, so the next accesses wrap to 0."""
        reg = self.pick(VECTOR_PTRS)
        pk = Packet()
        op = self.op_known_set(pk, reg, -self.rng.randrange(1, self.vbytes))
        if op is None:
            self.packet()
            return
        pk.add(op)
        self.emit(self.fill(pk))
        for _ in range(self.rng.randint(2, 4)):
            pk = Packet()
            if self.rok(reg):
                pk.add(self.op_vls(pk, (reg,)))
            self.emit(self.fill(pk))

    def seg_dotnew(self):
        """SALU producers read through .new, including producers that fail their guard."""
        pk = Packet()
        preds = [p for p in range(8) if self.pok(p)]
        rd = self.pick(self.writable(pk, 'r', DATA_REGS, LAT_SALU))
        ready = self.ready_regs()
        if rd is None or not preds or not self.rok(rd):
            self.packet()
            return
        pred = self.pick(preds)
        first = isa.addi(rd, self.pick(ready), self.rng.randrange(-256, 256), g=('p', pred))
        pk.add(Planned(first, 'salu', certain=False, writes=[('r', rd, LAT_SALU)],
                       salu_dest=('r', rd)))
        if self.n_salu > 1:
            second = isa.movk(rd, self.rng.randrange(-0x8000, 0x8000), g=('!p', pred))
            op = Planned(second, 'salu', certain=False, writes=[], salu_dest=('r', rd))
            pk.ops.append(op)
        consumer = self.pick([self.op_sls, self.op_valu, self.op_vmac])
        self.prefer_new = True
        try:
            for _ in range(4):
                op = consumer(pk)
                if op is not None:
                    pk.add(op)
                    break
        finally:
            self.prefer_new = False
        self.fill(pk)
        self.emit(pk)

    def seg_complement(self):
        """Two writes of one register under complementary guards."""
        pk = Packet()
        pred = self.pick([p for p in DATA_PREDS if self.pok(p)])
        if pred is None:
            raise Retry('no predicate')
        guards = (('p', pred), ('!p', pred))
        if self.n_salu > 1 and self.chance(0.5):
            rd = self.pick(self.writable(pk, 'r', DATA_REGS, LAT_SALU))
            ready = self.ready_regs()
            if rd is None or not ready:
                raise Retry('no register')
            for g in guards:
                pk.ops.append(Planned(isa.addi(rd, self.pick(ready), self.rng.randrange(-256, 256),
                                               g=g), 'salu', certain=False,
                                      writes=[('r', rd, LAT_SALU)], salu_dest=('r', rd)))
            pk.dests.add(('r', rd))
        else:
            ptr = self.pick([r for r in VECTOR_PTRS if self.rok(r)])
            vd = self.pick(self.writable(pk, 'v', range(16), LAT_VLOAD))
            if ptr is None or vd is None:
                raise Retry('no vector load')
            for g in guards:
                off = self.rng.randrange(-64, 64)
                span = self.vector_span(sy_model.signed32(self.state.kval[ptr]) + off)
                if not self.access_ok(pk, span, 'vector_load', False):
                    raise Retry('load span')
                pk.ops.append(Planned(isa.vld(vd, ptr, off, 0, g=g), 'vls', vector=True,
                                      certain=False, writes=[('v', vd, LAT_VLOAD)],
                                      marks=[('vector_load', span)]))
            pk.dests.add(('v', vd))
        self.emit(self.fill(pk))

    def delay_packets(self, count=3):
        for slot in range(1, count + 1):
            self.in_delay = slot
            try:
                self.packet(ctl=False) if self.chance(0.7) else self.packet(extra=[
                    Planned(isa.nop(), 'ctl')])
            finally:
                self.in_delay = 0

    def junk(self):
        """Packets that the branch skips; they must never execute."""
        for _ in range(self.rng.randint(1, 3)):
            words = [isa.movk(self.rng.randrange(20), self.rng.randrange(-0x8000, 0x8000))
                     for _ in range(self.rng.randint(1, min(2, self.n_salu)))]
            self.items.append((self.addr, isa.packet(words)))
            self.addr += 4 * len(words)

    def seg_branch(self):
        st = self.state
        form = self.rng.choice(['taken', 'not_taken', 'either', 'br', 'br_new'])
        self.form = form
        target = self.new_label('target')
        pk = Packet()
        if form == 'taken' or form == 'not_taken':
            choices = [None] if form == 'taken' else []
            for pred in (FALSE_PRED, TRUE_PRED):
                if self.pok(pred) and st.pknown[pred] is not None:
                    passes = bool(st.pknown[pred])
                    choices.append(('p', pred) if passes == (form == 'taken') else ('!p', pred))
            if not choices:
                raise Retry('no known guard')
            g = self.pick(choices)
            pk.add(Planned(isa.b(target if form == 'taken' else 'spin', g=g), 'ctl'))
        elif form == 'either':
            pred = self.pick([p for p in range(8) if self.pok(p)])
            g = ('!p' if self.chance(0.5) else 'p', pred) if pred is not None else None
            pk.add(Planned(isa.b(target, g=g), 'ctl'))
        else:
            if form == 'br_new':
                if not self.can_write(pk, 'r', TARGET_REG, LAT_SALU):
                    raise Retry('target register busy')
                producer = isa.Ref(lambda address, labels, name=target: isa.movk(
                    TARGET_REG, labels[name]), f'movk {target}')
                pk.add(Planned(producer, 'salu', writes=[('r', TARGET_REG, LAT_SALU)],
                               salu_dest=('r', TARGET_REG)))
                pk.add(Planned(isa.br(TARGET_REG, n=True), 'ctl'))
            else:
                pre = Packet()
                if not self.can_write(pre, 'r', TARGET_REG, LAT_SALU):
                    raise Retry('target register busy')
                producer = isa.Ref(lambda address, labels, name=target: isa.movk(
                    TARGET_REG, labels[name]), f'movk {target}')
                pre.add(Planned(producer, 'salu', writes=[('r', TARGET_REG, LAT_SALU)],
                                salu_dest=('r', TARGET_REG)))
                self.emit(self.fill(pre))
                if not self.rok(TARGET_REG):
                    self.packet()
                pk = Packet()
                pk.add(Planned(isa.br(TARGET_REG), 'ctl'))
        self.fill(pk, ctl=False)
        self.emit(pk)
        self.delay_packets()
        if form != 'not_taken' and form != 'either':
            self.junk()
        self.labels[target] = self.addr

    def seg_loop(self):
        form = self.rng.choice(['single', 'plain', 'plain', 'nested', 'both_end', 'guarded_off'])
        self.form = form
        if form in ('nested', 'both_end'):
            self.nested_loop(form == 'both_end')
        else:
            self.simple_loop(form)

    def loop_setup(self, n, count, start, end, use_register, g=None):
        if use_register:
            return Planned(isa.loop(n, start, end, COUNT_REG, g=g), 'ctl')
        return Planned(isa.loopi(n, start, end, count, g=g), 'ctl')

    def prepare_count(self):
        """Sets the count register one packet ahead, for LOOP."""
        pk = Packet()
        op = self.op_known_set(pk, COUNT_REG, self.rng.randrange(0, 5))
        if op is None:
            return None
        pk.add(op)
        self.emit(self.fill(pk))
        return self.state.kval[COUNT_REG]

    def body_plan(self, length):
        return [self.chance(0.6) for _ in range(length)]

    def forget_data_preds(self):
        # A later iteration sees what the body wrote, so guards on data
        # predicates are unknown from the loop start on.
        for pred in DATA_PREDS:
            self.state.pknown[pred] = None

    def run_body(self, plan, start_label, end_label):
        """Body packets under the landing limit of this loop."""
        self.forget_data_preds()
        vectors = sum(plan)
        outer = self.limit
        self.limit = (self.state.t + len(plan), self.state.u + vectors)
        if outer is not None:
            self.limit = (min(self.limit[0], outer[0]), min(self.limit[1], outer[1]))
        self.in_loop += 1
        try:
            for k, vector in enumerate(plan):
                label = start_label if k == 0 else None
                if k == len(plan) - 1:
                    self.labels[end_label] = self.addr
                self.packet(vector=vector, label=label)
        finally:
            self.in_loop -= 1
            self.limit = outer

    def simple_loop(self, form):
        n = self.rng.randrange(2)
        use_register = form == 'plain' and self.chance(0.4)
        count = self.prepare_count() if use_register else self.rng.randrange(0, 6)
        if count is None:
            raise Retry('count register busy')
        start, end = self.new_label('loop_start'), self.new_label('loop_end')
        length = 1 if form == 'single' else self.rng.randint(1, 8)
        lead = max(0, 2 - (length - 1)) if form != 'single' else 2
        lead = self.rng.randint(lead, lead + 1)
        g = None
        if form == 'guarded_off':
            pred = FALSE_PRED if self.state.pknown[FALSE_PRED] == 0 else None
            if pred is None or not self.pok(pred):
                raise Retry('no false predicate')
            g = ('p', pred)
        setup = self.loop_setup(n, count, start, end, use_register, g)
        pk = Packet()
        pk.add(setup)
        self.fill(pk, ctl=False)
        address = self.emit(pk)
        for _ in range(lead):
            self.packet(vector=None)
        self.run_body(self.body_plan(length), start, end)
        self.loop_fields.append((address, start, end, use_register))

    def nested_loop(self, both_end):
        outer_start, outer_end = self.new_label('outer_start'), self.new_label('outer_end')
        inner_start = self.new_label('inner_start')
        inner_end = outer_end if both_end else self.new_label('inner_end')
        use_register = self.chance(0.4)
        outer_count = self.prepare_count() if use_register else self.rng.randrange(0, 4)
        if outer_count is None:
            raise Retry('count register busy')
        outer = self.loop_setup(1, outer_count, outer_start, outer_end, use_register)
        pk = Packet()
        pk.add(outer)
        outer_address = self.emit(self.fill(pk, ctl=False))

        inner_length = self.rng.randint(1, 5)
        pre = self.rng.randint(0, 2)
        post = 0 if both_end else self.rng.randint(1, 3)
        gap = max(0, 2 - (inner_length - 1))
        gap = self.rng.randint(gap, gap + 1)
        plan_pre = self.body_plan(pre + 1 + gap)
        plan_inner = self.body_plan(inner_length)
        plan_post = self.body_plan(post)
        vectors = sum(plan_pre) + sum(plan_inner) + sum(plan_post)
        total = len(plan_pre) + inner_length + post
        saved = self.limit
        self.forget_data_preds()
        self.limit = (self.state.t + total, self.state.u + vectors)
        self.in_loop += 1
        try:
            inner = self.loop_setup(0, self.rng.randrange(0, 5), inner_start, inner_end, False)
            for k, vector in enumerate(plan_pre):
                extra = [inner] if k == pre else []
                label = outer_start if k == 0 else None
                address = self.packet(vector=vector, label=label, extra=extra, ctl=not extra)
                if extra:
                    inner_address = address
            self.run_body(plan_inner, inner_start, inner_end)
            for k, vector in enumerate(plan_post):
                if k == len(plan_post) - 1:
                    self.labels[outer_end] = self.addr
                self.packet(vector=vector)
        finally:
            self.in_loop -= 1
            self.limit = saved
        self.loop_fields.append((outer_address, outer_start, outer_end, use_register))
        self.loop_fields.append((inner_address, inner_start, inner_end, False))

    def fields_fit(self):
        for address, start, end, use_register in self.loop_fields:
            start_words = (self.labels[start] - address) // 4
            length = (self.labels[end] - self.labels[start]) // 4
            start_bits, len_bits = (5, 8) if use_register else (4, 7)
            if not (0 <= start_words < 1 << start_bits and 0 <= length < 1 << len_bits):
                return False
        return True

    # PROLOGUE AND EPILOGUE
    def prologue(self):
        rng = self.rng
        for base, size in ((SCALAR_BASE, SCALAR_BYTES), (CROSS_BASE, CROSS_BYTES)):
            self.data[base] = bytes(rng.getrandbits(8) for _ in range(size))
        self.data[0] = bytes(rng.getrandbits(8) for _ in range(VECTOR_LOW))
        self.data[self.dtcm_bytes - VECTOR_TOP] = bytes(rng.getrandbits(8)
                                                        for _ in range(VECTOR_TOP))

        known = {r: self.pointer_value(r) for r in KNOWN_REGS}
        known[AXI_PTR] = AXI_BASE
        known[TARGET_REG] = 0
        known[PRED_REG] = (rng.getrandbits(6) | 1 << TRUE_PRED)
        setups = []
        for reg, value in known.items():
            if reg == AXI_PTR:
                setups.append([isa.mvkh(reg, value >> 16)])
            else:
                setups.append([isa.movk(reg, value)])
        self.state.kval.update({r: v & 0xFFFFFFFF for r, v in known.items()})
        salu_ops = [op for ops in setups for op in ops]
        salu_ops.append(isa.cmpi(TRUE_PRED, TARGET_REG, 0, 'eq'))
        self.state.pknown = [0] * 7 + [1]

        loads = [isa.ld(r, SCALAR_PTRS[0], self.rng.randrange(-16, 16), size=2) for r in DATA_REGS]
        vloads = [isa.vld(v, self.pick(VECTOR_PTRS), rng.randrange(-64, 64), 0) for v in range(16)]
        packets = []
        first = [salu_ops.pop(0) for _ in range(self.n_salu)]
        packets.append(first)
        while salu_ops or loads or vloads:
            ops = [salu_ops.pop(0) for _ in range(min(self.n_salu, len(salu_ops)))]
            if loads and len(packets) >= 1:
                ops.append(loads.pop(0))
            for _ in range(2):
                if vloads and len(packets) >= 6 and len(ops) < self.issue_w:
                    ops.append(vloads.pop(0))
            packets.append(ops[:self.issue_w])
        for ops in packets:
            self.items.append((self.addr, isa.packet(ops)))
            self.addr += 4 * len(ops)
        count = len(packets)
        self.state.t = count
        self.state.u = sum(any(isa_word_is_vector(w) for w in ops) for ops in packets)
        self.state.sready = [count + 3] * 32
        self.state.vready = [self.state.u + 4] * 16
        self.state.vw = [True] * 16
        self.state.pready = [count + 1] * 8
        for _ in range(3):
            self.packet(vector=False)

        # lane predicates and accumulators
        k = 0
        while k < 8:
            vregs = self.ready_vregs()
            if not vregs:
                self.packet(vector=True)
                continue
            pk = Packet()
            pk.add(Planned(isa.vcmp(k, self.pick(vregs), self.pick(vregs), rng.randrange(4),
                                    rng.randrange(8)), 'valu', vector=True,
                           writes=[('lp', k, LAT_VALU)]))
            pk.add(Planned(isa.vmac(k, self.pick(vregs), self.pick(vregs), ow=True), 'vmac',
                           vector=True, acc=(k, (0, 1, 2))))
            self.emit(pk)
            k += 1

    def epilogue(self):
        self.labels['stop'] = self.addr
        self.items.append((self.addr, isa.packet([isa.sync(0xFFFF, m=True)])))
        self.addr += 4
        self.labels['spin'] = self.addr
        self.items.append((self.addr, isa.packet([isa.b('spin')])))
        self.addr += 4
        for _ in range(3):
            self.items.append((self.addr, isa.packet([isa.nop()])))
            self.addr += 4

    # WHOLE PROGRAM
    def segment(self):
        kind = self.rng.choices(['straight', 'known', 'sync_vext', 'exchange', 'wrap', 'dotnew',
                                 'complement', 'branch', 'loop'], [6, 2, 2, 1, 1, 2, 1, 2, 3])[0]
        self.form = None
        getattr(self, f'seg_{kind}')()
        return f'{kind}.{self.form}' if self.form else kind

    def snapshot(self):
        return (copy.deepcopy(self.state), len(self.items), self.addr, dict(self.labels),
                list(self.loop_fields), set(self.protected), self.label_count)

    def restore(self, snap):
        state, count, self.addr, self.labels, self.loop_fields, self.protected, \
            self.label_count = snap
        self.state = state
        del self.items[count:]

    def generate(self):
        self.loop_fields = []
        self.stats = collections.Counter()
        self.prologue()
        failures = 0
        while len(self.items) < self.target_packets and failures < 200:
            snap = self.snapshot()
            try:
                kind = self.segment()
                if not self.fields_fit():
                    raise Retry('loop fields')
                self.protected = set()
                if self.check_segments and self.flags():
                    raise Retry('model flags')
                self.stats[kind] += 1
            except Retry:
                failures += 1
                self.restore(snap)
        self.epilogue()
        return self.program()

    def program(self):
        prog = isa.Program(self.issue_w, self.itcm_bytes, self.dtcm_bytes)
        prog.labels = dict(self.labels)
        for address, words in self.items:
            prog.emit(words if isinstance(words, list) else [words], at=address)
        for address, data in self.data.items():
            prog.data(address, data)
        return prog

    def flags(self):
        """Model flags of the program so far, ended by a temporary stop packet."""
        saved = (len(self.items), self.addr, dict(self.labels))
        self.epilogue()
        prog = self.program()
        result = check(prog, self.params)
        del self.items[saved[0]:]
        self.addr, self.labels = saved[1], saved[2]
        return problems(result)


def isa_word_is_vector(word):
    return isinstance(word, int) and (word >> 22 & 7) >= 4


def check(prog, params, max_packets=200000):
    model = sy_model.Model({key: params[key] for key in
                            ('issue_w', 'vlen', 'n_salu', 'itcm_bytes', 'dtcm_bytes')}, quiet=True)
    return model.run(prog.image(params['itcm_bytes']), prog.dtcm_image(params['dtcm_bytes']),
                     BOOT, prog.labels['stop'], max_packets=max_packets)


def problems(result):
    """Model flags, exceptions and a missing stop, which a generated program must not have."""
    found = list(result.flags)
    found += [line for line in result.log if line.split()[1] in ('X', 'I')]
    if result.reason != 'stop':
        found.append(f'ended by {result.reason}')
    return found


def generate(params, seed, packets=300):
    """A flag-free random program, the same for every call with one seed."""
    prog = Generator(params, seed, packets).generate()
    if problems(check(prog, params)):
        # The scoreboard missed a rule, so every segment is now checked on the model.
        prog = Generator(params, seed, packets, check_segments=True).generate()
        found = problems(check(prog, params))
        if found:
            raise RuntimeError(f'seed {seed}: generated program is flagged: {found[0]}')
    return prog


# COMMAND LINE
def seed_list(text):
    seeds = []
    for part in text.split(','):
        first, _, last = part.partition('-')
        seeds += list(range(int(first), int(last or first) + 1))
    return seeds


def main(argv=None):
    parser = argparse.ArgumentParser(description='Random packet programs, checked on the model')
    parser.add_argument('--build', default='small', choices=sorted(isa.BUILDS))
    parser.add_argument('--seeds', type=seed_list, default=[1], help='list such as 1-50 or 3,7')
    parser.add_argument('--packets', type=int, default=300)
    parser.add_argument('--out', type=Path, help='folder for itcm.hex and dtcm.hex per seed')
    args = parser.parse_args(argv)

    params = dict(isa.BUILDS[args.build])
    failed = 0
    for seed in args.seeds:
        prog = generate(params, seed, args.packets)
        result = check(prog, params)
        found = problems(result)
        problem = found[0] if found else ''
        print(f'{"FAIL" if problem else "PASS"} seed {seed}: {len(prog.packets)} packets placed, '
              f'{result.packets} executed {problem}'.rstrip())
        failed += bool(problem)
        if args.out:
            folder = args.out / f'seed{seed}'
            folder.mkdir(parents=True, exist_ok=True)
            isa.write_hex(folder / 'itcm.hex', prog.image(params['itcm_bytes']), 16)
            isa.write_hex(folder / 'dtcm.hex', prog.dtcm_image(params['dtcm_bytes']), 16)
    print(f'{len(args.seeds) - failed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
