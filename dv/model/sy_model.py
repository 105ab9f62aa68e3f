#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

if __package__ in (None, ''):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import isa  # noqa: E402
from dv.model import vector_ops as vo  # noqa: E402
from dv.model.decode import (CTL, SALU, SLS, VALU, VLS, VMAC, NEW_SOURCES,  # noqa: E402
                             decode, salu_destination)
from dv.model.decode import (CSR, IER, IFR, ISTP, IRP, NRP, EPC, ECAUSE, EADDR,  # noqa: E402
                             LC0, LS0, LE0, LC1, LS1, LE1, PRED, CYCLO, CYCHI, EBT, EBD,
                             LOOP_CREGS, NUM_CREGS)

MASK32 = 0xFFFFFFFF

# CSR BITS
GIE, PGIE, NPGIE, EPGIE, NMI_ACTIVE, EXC_ACTIVE = (1 << bit for bit in range(6))

# EXCEPTION CAUSES
ILLEGAL, COLLISION, MISALIGNED, BUS_ERROR, LOOP_OVERFLOW, DOUBLE_FAULT = 1, 2, 3, 4, 5, 15

# VECTOR TABLE ENTRIES
NMI_ENTRY, EXC_ENTRY = 0, 17
NMI_ID = 16

LAT_SALU, LAT_SLOAD, LAT_VALU, LAT_VMAC, LAT_VLOAD = 1, 3, 2, 4, 4
BRANCH_DELAY = 3
LOOP_BUFFER = 32
LOOP_RULE_DISTANCE = 3
LS_MOVE_DISTANCE = 7
ITCM_WORD = 16         # bytes that a DMA write leaves old or new together
WRITE_LEAD = 64        # packets by which the data of a DMA write can precede its response

LOOP_REGS = ((LC0, LS0, LE0), (LC1, LS1, LE1))
BRANCH_OPS = ('b', 'br')


class PacketException(Exception):
    def __init__(self, cause, address=0):
        super().__init__(cause)
        self.cause = cause
        self.address = address


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def compare(a, b, cond):
    """CMP conditions on 32-bit register values."""
    if cond >= 6:
        return int(a & MASK32 < b & MASK32) if cond == 6 else int(a & MASK32 >= b & MASK32)
    return int(vo.compare(signed32(a), signed32(b), cond))


def alu(fn, a, b):
    shift = b & 31
    sa, sb = signed32(a), signed32(b)
    results = {
        0: a + b, 1: a - b, 2: a & b, 3: a | b, 4: a ^ b,
        5: a << shift, 6: (a & MASK32) >> shift, 7: sa >> shift,
        8: min(sa, sb), 9: max(sa, sb), 10: min(a, b), 11: max(a, b),
        12: sign_extend(a, 16) * sign_extend(b, 16), 13: (a & 0xFFFF) * (b & 0xFFFF),
        14: abs(sa),
    }
    return results[fn] & MASK32


# AXI MASTER
class AxiMemory:
    """Flat memory behind the AXI master, zero where never written."""

    def __init__(self):
        self.bytes = {}
        self.accesses = []

    def __call__(self, write, address, size, data=0):
        self.accesses.append(('w' if write else 'r', address, size, data))
        if write:
            for offset in range(size):
                self.bytes[address + offset] = (data >> (8 * offset)) & 0xFF
            return True, 0
        value = 0
        for offset in range(size):
            value |= self.bytes.get(address + offset, 0) << (8 * offset)
        return True, value


# PENDING WRITES
@dataclass
class Pending:
    land: int      # first packet number of its side that sees the value
    seq: int
    kind: str      # 'r', 'p', 'v' or 'lp'
    idx: int
    value: object


@dataclass
class Branch:
    target: int
    left: int                  # delay packets still to execute
    rearm: tuple = None        # (target, delay) re-armed by RETE on landing
    serial: int = 0            # ITCM writes that responded before it committed
    returns: bool = False


@dataclass
class Packet:
    address: int
    ops: list
    size: int
    error: str = ''


@dataclass
class PacketLog:
    r: list = field(default_factory=list)
    p: list = field(default_factory=list)
    c: list = field(default_factory=list)
    v: list = field(default_factory=list)
    lp: list = field(default_factory=list)
    a: list = field(default_factory=list)
    m: list = field(default_factory=list)


@dataclass
class ItcmTrace:
    """What the testbench saw of the ITCM and the halts: DMA writes, halts and
    their ends in log order, the op words that ran, and the register writes."""
    events: dict = field(default_factory=dict)   # packet count -> [('W', addr, data) or ('H', what)]
    ops: dict = field(default_factory=dict)      # packet index -> op words
    registers: dict = field(default_factory=dict)  # (packet index, register) -> value written


@dataclass
class Result:
    log: list
    flags: list
    dtcm: bytes
    reason: str
    packets: int
    model: object = None

    def log_text(self):
        return ''.join(line + '\n' for line in self.log)


# MODEL
class Model:
    def __init__(self, build='small', issue_w=None, vlen=None, n_salu=None, itcm_bytes=None,
                 dtcm_bytes=None, axi=None, quiet=False, **unused):
        params = dict(isa.BUILDS[build]) if isinstance(build, str) else dict(build)
        for name, value in (('issue_w', issue_w), ('vlen', vlen), ('n_salu', n_salu),
                            ('itcm_bytes', itcm_bytes), ('dtcm_bytes', dtcm_bytes)):
            if value is not None:
                params[name] = value
        self.issue_w = params['issue_w']
        self.vlen = params['vlen']
        self.n_salu = params['n_salu']
        self.itcm_bytes = params['itcm_bytes']
        self.dtcm_bytes = params['dtcm_bytes']
        self.vbytes = self.vlen // 8
        self.mac_lanes = self.vlen // 16
        self.unit_limits = {SALU: self.n_salu, CTL: 1, SLS: 1, VALU: 1, VMAC: 1, VLS: 2}
        self.axi = axi or AxiMemory()
        self.quiet = quiet

    # STATE
    def reset(self, itcm, dtcm, boot):
        self.itcm = bytearray(bytes(itcm).ljust(self.itcm_bytes, b'\0')[:self.itcm_bytes])
        self.line_bytes = 4 * self.issue_w
        self.versions = {}          # written ITCM word -> [(write serial, bytes)]
        self.write_serial = 0       # ITCM writes applied so far
        self.index_serial = 0       # the same before the writes logged at this packet
        self.dtcm = np.zeros(self.dtcm_bytes, dtype=np.uint8)
        dtcm = bytes(dtcm)[:self.dtcm_bytes]
        self.dtcm[:len(dtcm)] = np.frombuffer(dtcm, dtype=np.uint8)
        self.packets = {}

        self.r = [0] * 32
        self.p = [0] * 8
        self.cr = [0] * NUM_CREGS
        self.v = np.zeros((16, self.vbytes), dtype=np.uint8)
        self.lp = np.zeros((8, self.vbytes), dtype=bool)
        self.acc = np.zeros((8, self.mac_lanes), dtype=np.int64)
        self.v_written = [False] * 16
        self.lp_written = [False] * 8
        self.acc_written = [[False] * 3 for _ in range(8)]
        self.vext_ok = [False] * 16

        self.pc = self._wrap(boot)
        self.index = 0
        self.scalar_count = 0
        self.vector_count = 0
        self.seq = 0
        self.scalar_pending = []
        self.vector_pending = []
        self.scalar_shadow = []
        self.vector_shadow = []
        self.branch = None
        self.shadow_left = 0

        self.slots = {}             # loop-buffer slot -> (address, op words)
        self.next_slot = 0
        self.start_slot = [None, None]
        self.back_edge_to = None
        self.unrecorded = False     # pass after a return or a move to LS
        self.single_pass = [False, False]   # set up with count 0 and not yet at its end
        self.redirect_mark = 0      # writes up to this serial precede the last redirect
        self.entry_allow = None     # (vector line, mark) until the first redirect after entry
        self.enabled = [False] * 17
        self.enabled_at = [None] * 17
        self._track_enables(0)
        self.loop_setup_at = [None, None]
        self.loop_mvc_at = [None, None]
        self.loop_ls_at = [None, None]
        self.loop_old_end = [None, None]        # (LE before the last move to it, packet of the move)
        self.first_pass_start = [None, None]    # start not yet reached since the setup

        self.marks = {key: np.zeros(self.dtcm_bytes, dtype=bool)
                      for key in ('scalar_load', 'scalar_store', 'vector_load', 'vector_store')}

        self.log = []
        self.flags = []
        self.halted = False

    # RUN
    def run(self, itcm, dtcm, boot=0, stop=None, replay=(), max_packets=1_000_000, trace=None):
        self.reset(itcm, dtcm, boot)
        self.trace = trace
        interrupts, bus_errors = {}, set()
        # Two entries can share a packet index: an NMI taken before the first
        # packet of an irq handler.
        for entry in replay:
            if entry[0] == 'irq':
                interrupts.setdefault(entry[1], []).append(entry[2])
            elif entry[0] == 'bus_error':
                bus_errors.add(entry[1])
            else:
                interrupts.setdefault(entry[0], []).append(entry[1])
        self.bus_errors = bus_errors

        reason = 'max packets'
        while self.index < max_packets:
            self.index_serial = self.write_serial
            if trace is not None:
                for event in trace.events.get(self.index, ()):
                    if event[0] == 'W':
                        self._itcm_write(*event[1:])
                    else:
                        self._halt_event(event[1])
            for ident in interrupts.get(self.index, ()):
                self._interrupt(ident)
            committed = self._step()
            if self.halted:
                reason = 'double fault'
                break
            if committed is not None and stop is not None and committed == stop:
                reason = 'stop'
                break
        if reason == 'max packets':
            self._flag(f'no stop after {max_packets} packets')

        self._land_scalar()
        self._land_vector()
        return Result(self.log, self.flags, self.dtcm.tobytes(), reason, self.index, self)

    def _flag(self, message, index=None):
        text = f'packet {self.index if index is None else index}: {message}'
        self.flags.append(text)
        if not self.quiet:
            print(f'flag: {text}', file=sys.stderr)

    # FETCH AND STATIC CHECKS
    def _chain(self, pc):
        """Op words from pc to the first op without the parallel bit, at most ISSUE_W."""
        words = []
        address = pc
        while len(words) < self.issue_w:
            offset = address % self.itcm_bytes
            words.append(int.from_bytes(self.itcm[offset:offset + 4], 'little'))
            if not words[-1] >> 31:
                break
            address = (address + 4) & MASK32
        return tuple(words)

    def _packet_at(self, pc, words):
        key = (pc, words)
        if key not in self.packets:
            self.packets[key] = self._form_packet(pc, words)
        return self.packets[key]

    def _form_packet(self, pc, words):
        ops = [decode(word, (pc + 4 * k) & MASK32) for k, word in enumerate(words)]
        if words[-1] >> 31:
            return Packet(pc, ops, len(ops), f'chain longer than {self.issue_w} ops')
        packet = Packet(pc, ops, len(ops))

        for op in ops:
            if op.error:
                packet.error = op.error
                return packet

        counts = {}
        for op in ops:
            counts[op.unit] = counts.get(op.unit, 0) + 1
            if counts[op.unit] > self.unit_limits[op.unit]:
                packet.error = f'more {op.unit} ops than units'
                return packet

        for consumer, target in self._new_reads(ops):
            producers = self._candidates(ops, target)
            if not producers:
                packet.error = f'{consumer.name}: .new of {target} without a SALU producer'
                return packet
            if any(ops[i].guard_new for i in producers):
                packet.error = f'{consumer.name}: .new producer has a .new guard'
                return packet
        return packet

    @staticmethod
    def _new_reads(ops):
        for op in ops:
            if op.guarded and op.guard_new:
                yield op, ('p', op.guard_pred)
            source = NEW_SOURCES.get(op.name)
            if source and op.f.get(source[0]):
                yield op, ('r', op.f[source[1]])

    @staticmethod
    def _candidates(ops, target):
        return [i for i, op in enumerate(ops) if op.unit == SALU and salu_destination(op) == target]

    # REGISTER ACCESS
    # Shadow checks use the pending writes as they stood at packet start, because
    # every source is read there, before the packet's own writes are queued.
    def _sread(self, idx):
        if any(entry.kind == 'r' and entry.idx == idx for entry in self.scalar_shadow):
            self.packet_flags.append(f'r{idx} read inside the shadow of a pending write')
        return self.r[idx]

    def _pread(self, idx):
        if any(entry.kind == 'p' and entry.idx == idx for entry in self.scalar_shadow):
            self.packet_flags.append(f'p{idx} read inside the shadow of a pending write')
        return self.p[idx]

    def _pending(self, queue, count, kind, idx, value, latency, flags):
        land = count + latency
        for entry in queue:
            if entry.kind == kind and entry.idx == idx and entry.land >= land:
                flags.append(f'{kind}{idx} write lands before an older pending write')
        queue.append(Pending(land, self.seq, kind, idx, value))
        self.seq += 1

    def _swrite(self, kind, idx, value, latency):
        self._pending(self.scalar_pending, self.scalar_count, kind, idx, value, latency,
                      self.packet_flags)
        getattr(self.plog, kind).append((idx, value))

    def _land_scalar(self, limit=None):
        keep = []
        for entry in sorted(self.scalar_pending, key=lambda e: (e.land, e.seq)):
            if limit is None or entry.land <= limit:
                if entry.kind == 'r':
                    self.r[entry.idx] = entry.value & MASK32
                else:
                    self.p[entry.idx] = entry.value
            else:
                keep.append(entry)
        self.scalar_pending = keep

    def _land_vector(self, limit=None, only=None):
        keep = []
        for entry in sorted(self.vector_pending, key=lambda e: (e.land, e.seq)):
            due = limit is None or entry.land <= limit
            if only is not None:
                due = entry.kind == 'v' and entry.idx in only
            if due:
                if entry.kind == 'v':
                    self.v[entry.idx] = entry.value
                    self.v_written[entry.idx] = True
                else:
                    self.lp[entry.idx] = entry.value
                    self.lp_written[entry.idx] = True
            else:
                keep.append(entry)
        self.vector_pending = keep

    def _wrap(self, pc):
        return (pc & MASK32) % self.itcm_bytes

    # ENTRY
    def _vector_address(self, entry):
        line = self.issue_w * 4
        return self._wrap((self.cr[ISTP] & ~(line - 1)) + entry * line)

    def _interrupt(self, ident):
        pc = self.pc
        csr = self.cr[CSR]
        if self.shadow_left:
            self._flag(f'interrupt {ident} replayed before a delay packet')
        if ident == NMI_ID:
            if csr & NMI_ACTIVE:
                self._flag('NMI replayed while NMI active')
        elif not (csr & GIE and self.cr[IER] >> ident & 1):
            self._flag(f'irq {ident} replayed while disabled')

        self.log.append(f'{self.index} I {ident} {pc:08x}')
        self._land_scalar()
        # The vector line may have been read at prioritization, any time
        # after the line was enabled.
        self.redirect_mark = max(self.redirect_mark, self.index_serial)
        self.back_edge_to = None
        entry = NMI_ENTRY if ident == NMI_ID else ident + 1
        mark = self.enabled_at[ident] if self.enabled_at[ident] is not None else 0
        self.entry_allow = (self._vector_address(entry) // self.line_bytes, mark)
        if ident == NMI_ID:
            self.cr[NRP] = pc
            csr = (csr & ~NPGIE) | (NPGIE if csr & GIE else 0) | NMI_ACTIVE
            self.pc = self._vector_address(NMI_ENTRY)
        else:
            self.cr[IRP] = pc
            csr = (csr & ~PGIE) | (PGIE if csr & GIE else 0)
            self.pc = self._vector_address(ident + 1)
        self.cr[CSR] = csr & ~GIE
        self._track_enables(self.index_serial)

    def _exception(self, cause, pc, address=0):
        csr = self.cr[CSR]
        if csr & EXC_ACTIVE:
            self.log.append(f'{self.index} X {DOUBLE_FAULT} {pc:08x}')
            self.index += 1
            self.cr[ECAUSE] = DOUBLE_FAULT
            self.halted = True
            return
        self.log.append(f'{self.index} X {cause} {pc:08x}')
        self.redirect_mark = self.write_serial
        self.index += 1
        self._land_scalar()

        self.cr[EPC] = pc
        self.cr[ECAUSE] = cause
        self.cr[EADDR] = address if cause in (MISALIGNED, BUS_ERROR) else 0
        if self.branch is not None:
            self.cr[EBT] = self.branch.target
            self.cr[EBD] = self.branch.left
        else:
            self.cr[EBT] = 0
            self.cr[EBD] = 0
        self.branch = None
        self.shadow_left = 0
        csr = (csr & ~EPGIE) | (EPGIE if csr & GIE else 0) | EXC_ACTIVE
        self.cr[CSR] = csr & ~GIE
        self._track_enables(self.write_serial)
        self.pc = self._vector_address(EXC_ENTRY)

    # HALTS
    # Leaving a halt is a redirect after every ITCM write logged before it.
    def _halt_event(self, what):
        self.log.append(f'{self.index} H {what}')
        if what == 'halt':
            if self.shadow_left:
                self._flag('halt logged before a delay packet')
        else:
            self.redirect_mark = self.write_serial
            self.entry_allow = None

    # PACKET
    def _step(self):
        """Executes the packet at pc; returns its address if it committed."""
        pc = self.pc
        self._land_scalar(self.scalar_count)
        self.scalar_shadow = list(self.scalar_pending)
        self.packet_flags = []
        self.plog = PacketLog()
        self.stores = []
        try:
            effects = self._execute(pc)
        except PacketException as exc:
            self.back_edge_to = self.entry_allow = None
            self._exception(exc.cause, pc, exc.address)
            return None
        self.back_edge_to = None

        effects()
        for message in dict.fromkeys(self.packet_flags):
            self._flag(message)
        self._write_log(pc)
        self._track_enables(self.write_serial)
        self.index += 1
        self.scalar_count += 1
        return pc

    def _execute(self, pc):
        slot = self._slot_for(pc)
        words = self._words_for(pc, slot)
        self.ran_words = words
        packet = self._packet_at(pc, words)
        if packet.error:
            raise PacketException(ILLEGAL)
        ops = packet.ops
        names = [op.name for op in ops]

        # Branch shadow
        if self.shadow_left:
            if any(name in BRANCH_OPS or name == 'sync' for name in names):
                raise PacketException(ILLEGAL)
            if any(op.name == 'mvc' and op.f['dir'] == 1 and op.f['cr'] == ISTP for op in ops):
                raise PacketException(ILLEGAL)
            if self.shadow_left == 1 and any(name in ('ld', 'st') for name in names):
                raise PacketException(ILLEGAL)

        # Guards and SALU results
        passes = {}
        results = {}
        for i, op in enumerate(ops):
            if not op.guarded:
                passes[i] = True
            elif not op.guard_new:
                passes[i] = bool(self._pread(op.guard_pred) ^ op.guard_neg)
        for i, op in enumerate(ops):
            if op.unit == SALU and i in passes and passes[i]:
                results[i] = self._salu(op)

        def new_value(kind, idx):
            values = [results[i] for i in self._candidates(ops, (kind, idx)) if passes.get(i)]
            if values:
                return values[0]
            return self._sread(idx) if kind == 'r' else self._pread(idx)

        for i, op in enumerate(ops):
            if i not in passes:
                passes[i] = bool(new_value('p', op.guard_pred) ^ op.guard_neg)
                if op.unit == SALU and passes[i]:
                    results[i] = self._salu(op)

        def operand(op, source_field, reg_field):
            if op.f.get(source_field):
                return new_value('r', op.f[reg_field])
            return self._sread(op.f[reg_field])

        # Write collisions
        writes = []
        for i, op in enumerate(ops):
            if passes[i]:
                writes += self._destinations(op)
        if len(writes) != len(set(writes)):
            raise PacketException(COLLISION)

        live = [(op, i) for i, op in enumerate(ops) if passes[i]]
        scalar = {}
        for op, i in live:
            if op.is_vector or op.name in ('st', 'br'):
                scalar[i] = self._vector_scalars(op, operand)

        # Scalar memory access
        access = None
        for op, i in live:
            if op.name in ('ld', 'st'):
                access = self._scalar_access(op, i, scalar)

        # Loop buffer slot
        if slot is not None and slot[0] >= LOOP_BUFFER:
            raise PacketException(LOOP_OVERFLOW)

        # AXI access goes out last, once nothing else can stop the packet
        loaded = None
        if access is not None:
            loaded = self._memory_access(access)

        def effects():
            if slot is not None:
                self._record(pc, words, slot)
            self._commit(packet, ops, passes, results, scalar, access, loaded)

        return effects

    def _destinations(self, op):
        f = op.f
        name = op.name
        dest = salu_destination(op) if op.unit == SALU else None
        if dest:
            return [dest]
        out = []
        if name == 'mvc':
            if f['dir'] == 0:
                out.append(('r', f['r']))
            elif f['cr'] == PRED:
                out += [('p', i) for i in range(8)]
        elif name in ('ld', 'vext'):
            out.append(('r', f['rd']))
        if name in ('ld', 'st', 'vld', 'vst', 'vstm') and f['pi']:
            out.append(('r', f['ra']))
        if name in ('varith', 'variths', 'vshi', 'vshr', 'vlogic', 'vsel', 'vbcst', 'vshuf',
                    'vwin', 'vmova', 'vld', 'vlds'):
            out.append(('v', f['vd']))
        if name in ('vlpmov', 'vaccr') and f['dir'] == 0:
            out.append(('v', f['v']))
        return out

    def _vector_scalars(self, op, operand):
        """Scalar operands captured at packet start."""
        f = op.f
        values = {}
        source = NEW_SOURCES.get(op.name)
        if source:
            if op.name == 'br' and f['kind'] != 0:
                return values
            values['rs'] = operand(op, source[0], source[1])
        if op.name == 'vshr':
            values['rs'] = self._sread(f['rs'])
        if 'ra' in f and op.unit == VLS:
            values['ra'] = self._sread(f['ra'])
        if op.name in ('vlds', 'vsts'):
            values['rs'] = self._sread(f['rs'])
        return values

    # SALU
    def _salu(self, op):
        f = op.f
        name = op.name
        if name == 'alu':
            b = 0 if f['fn'] == 14 else self._sread(f['rb'])
            return alu(f['fn'], self._sread(f['ra']), b)
        if name == 'cmp':
            return compare(self._sread(f['ra']), self._sread(f['rb']), f['cond'])
        if name == 'plog':
            b = 0 if f['fn'] in (4, 5) else self._pread(f['pb'])
            return vo.plogic(self._pread(f['pa']), b, f['fn'])
        if name == 'mvkh':
            return (f['imm'] << 16) | (self._sread(f['rd']) & 0xFFFF)
        if name == 'addi':
            return (self._sread(f['ra']) + f['imm']) & MASK32
        if name == 'andi':
            return self._sread(f['ra']) & f['imm'] & MASK32
        if name == 'shi':
            a = self._sread(f['ra'])
            if f['kind'] == 0:
                return (a << f['sh']) & MASK32
            if f['kind'] == 1:
                return a >> f['sh']
            return (signed32(a) >> f['sh']) & MASK32
        if name == 'cmpi':
            return compare(self._sread(f['ra']), f['imm'] & MASK32, f['cond'])
        if name == 'movk':
            return f['imm'] & MASK32
        raise AssertionError(name)

    # SCALAR MEMORY
    def _scalar_access(self, op, i, scalar):
        f = op.f
        size = 1 << f['size']
        base = self._sread(f['ra'])
        step = f['off'] * size
        address = base if f['pi'] else (base + step) & MASK32
        if address % size:
            raise PacketException(MISALIGNED, address)
        data = scalar[i]['rs'] if op.name == 'st' else 0
        return dict(op=op, write=op.name == 'st', address=address, size=size, data=data,
                    post=(base + step) & MASK32 if f['pi'] else None)

    def _memory_access(self, access):
        address, size = access['address'], access['size']
        if address < self.dtcm_bytes:
            if access['write']:
                return None
            return int.from_bytes(self.dtcm[address:address + size].tobytes(), 'little')
        if self.index in self.bus_errors:
            raise PacketException(BUS_ERROR, address)
        mask = (1 << (8 * size)) - 1
        ok, value = self.axi(access['write'], address, size, access['data'] & mask)
        if not ok:
            raise PacketException(BUS_ERROR, address)
        return None if access['write'] else value & mask

    # LOOP BUFFER
    # Slots are taken in execution order. The start packet of a loop takes
    # slot 0, or the next slot inside the live body of the other loop, and
    # its back-edge returns to that slot. A body runs from LS up to LE modulo
    # ITCM_BYTES, so one whose LE lies below its LS crosses the top.
    def _active(self, n):
        lc, ls, le = LOOP_REGS[n]
        return (self.cr[ls], self.cr[le]) if self.cr[lc] or self.single_pass[n] else None

    def _offset(self, address, span):
        return (address - span[0]) % self.itcm_bytes

    def _in_body(self, address, span):
        return self._offset(address, span) <= self._offset(span[1], span)

    def _outermost(self):
        spans = [self._active(n) for n in (0, 1)]
        if spans[1] and (not spans[0] or self._offset(spans[0][0], spans[1])
                         <= self._offset(spans[0][1], spans[1])
                         <= self._offset(spans[1][1], spans[1])):
            return 1
        return 0 if spans[0] else None

    def _covered(self, pc):
        return any(span and self._in_body(pc, span) for span in map(self._active, (0, 1)))

    def _slot_for(self, pc):
        """(slot, loop whose start packet this is, or None), or None outside live bodies
        and in a pass that records nothing."""
        if self.unrecorded and self.back_edge_to is not None \
                and self.back_edge_to == self._outermost():
            self.unrecorded = False
        if self.unrecorded or not self._covered(pc):
            return None
        n = self.back_edge_to
        if n is not None and self.start_slot[n] is not None and self._active(n)[0] == pc:
            return self.start_slot[n], n
        for n in (0, 1):
            span = self._active(n)
            if span and span[0] == pc:
                other = self._active(1 - n)
                inside = other is not None and 0 < self._offset(pc, other) \
                    and self._in_body(pc, other)
                return (self.next_slot if inside else 0), n
        return self.next_slot, None

    def _record(self, pc, words, slot):
        number, start = slot
        self.slots[number] = (pc, words)
        self.next_slot = number + 1
        if start is not None:
            self.start_slot[start] = number

    def _release(self):
        self.slots = {number: entry for number, entry in self.slots.items()
                      if self._covered(entry[0])}
        if self._active(0) is None and self._active(1) is None:
            self.unrecorded = False

    # ITCM WRITES AND THE WORDS THAT RUN
    def _itcm_write(self, address, data):
        if self.trace is not None:
            self.log.append(f'{self.index} W {address:08x} {len(data)}')
        words = range(address // ITCM_WORD, (address + len(data) + ITCM_WORD - 1) // ITCM_WORD)
        for word in words:
            self.versions.setdefault(word, [(0, self._itcm_word(word))])
        for offset, byte in enumerate(data):
            self.itcm[(address + offset) % self.itcm_bytes] = byte
        self.write_serial += 1
        for word in words:
            self.versions[word].append((self.write_serial, self._itcm_word(word)))

    def _itcm_word(self, word):
        start = word * ITCM_WORD % self.itcm_bytes
        return bytes(self.itcm[start:start + ITCM_WORD])

    def _older_copy_allowed(self, pc, words):
        """Every 128-bit ITCM word of the packet holds ops that were current in it
        at some point after its mark: the last redirect, or for the vector line
        after an entry, the point where that interrupt was enabled."""
        groups = {}
        for k, op in enumerate(words):
            address = ((pc + 4 * k) & MASK32) % self.itcm_bytes
            groups.setdefault(address // ITCM_WORD, []).append((address % ITCM_WORD, op))
        for word, ops in groups.items():
            mark = self.redirect_mark
            if self.entry_allow and self.entry_allow[0] == word * ITCM_WORD // self.line_bytes:
                mark = min(mark, self.entry_allow[1])
            history = self.versions.get(word, [(0, self._itcm_word(word))])
            first = max(i for i, (serial, _) in enumerate(history) if serial <= mark)
            copies = [copy for _, copy in history[first:]] + self._coming_versions(word)
            if not any(all(int.from_bytes(copy[offset:offset + 4], 'little') == op
                           for offset, op in ops)
                       for copy in copies):
                return False
        return True

    def _coming_versions(self, word):
        """Versions of an ITCM word that the writes logged in the next WRITE_LEAD
        packets leave. Their data reaches the ITCM before their response."""
        versions = []
        copy = bytearray(self._itcm_word(word))
        base = word * ITCM_WORD
        for index in range(self.index + 1, self.index + WRITE_LEAD + 1):
            for event in self.trace.events.get(index, ()):
                if event[0] != 'W':
                    continue
                address, data = event[1], event[2]
                low, high = max(address, base), min(address + len(data), base + ITCM_WORD)
                if low < high:
                    copy[low - base:high - base] = data[low - address:high - address]
                    versions.append(bytes(copy))
        return versions

    def _words_for(self, pc, slot):
        """The words the packet runs: the loop-buffer copy of its slot, or the ITCM
        words, or the testbench's words where an older copy is allowed."""
        recorded = self.slots.get(slot[0]) if slot is not None else None
        if recorded is not None and recorded[0] == pc:
            expected = recorded[1]
        else:
            recorded = None
            expected = self._chain(pc)
        ran = self.trace.ops.get(self.index) if self.trace is not None else None
        if ran is None or ran == expected or recorded is not None:
            return expected
        if len(ran) <= self.issue_w and self._older_copy_allowed(pc, ran):
            return ran
        return expected

    def _track_enables(self, serial):
        csr, ier = self.cr[CSR], self.cr[IER]
        for ident in range(17):
            if ident == NMI_ID:
                on = not csr & NMI_ACTIVE
            else:
                on = bool(csr & GIE) and bool(ier >> ident & 1)
            if on and not self.enabled[ident]:
                self.enabled_at[ident] = serial
            self.enabled[ident] = on

    # COMMIT
    def _commit(self, packet, ops, passes, results, scalar, access, loaded):
        pc = packet.address
        cr_writes = []
        returns = None
        setup = None
        branch_target = None
        sync = None

        for i, op in enumerate(ops):
            if not passes[i]:
                continue
            f = op.f
            name = op.name
            if op.unit == SALU:
                kind, idx = salu_destination(op)
                self._swrite(kind, idx, results[i], LAT_SALU)
            elif name == 'b':
                branch_target = self._wrap(pc + 4 * f['off'])
            elif name == 'br':
                kind = f['kind']
                if kind == 0:
                    branch_target = self._wrap(scalar[i]['rs'] & ~3)
                else:
                    branch_target = self._wrap(self.cr[(IRP, NRP, EPC)[kind - 1]] & ~3)
                    returns = kind
            elif name in ('loop', 'loopi'):
                count = self._sread(f['rc']) if name == 'loop' else f['count']
                start = self._wrap(pc + 4 * f['start'])
                setup = (f['n'], count, start, self._wrap(start + 4 * f['len']))
            elif name == 'mvc':
                if f['dir'] == 0:
                    self._swrite('r', f['r'], self._read_creg(f['cr'], f['r']), LAT_SALU)
                else:
                    cr_writes.append((f['cr'], self._sread(f['r'])))
            elif name == 'sync':
                sync = f

        # SYNC completes before the packet's vector ops are forwarded
        if sync is not None:
            self._sync(sync['mask'], sync['m'])

        # Scalar memory and VEXT
        if access is not None:
            self._scalar_memory(access, loaded)
        for i, op in enumerate(ops):
            if passes[i] and op.name == 'vext':
                self._vext(op)

        # Vector packet
        if any(op.is_vector for op in ops):
            self._vector_packet(ops, passes, scalar)

        # Stores of the packet land after every load has read memory
        self._apply_stores()

        for cr, value in cr_writes:
            self._write_creg(cr, value)

        self._next_pc(packet, ops, branch_target, returns, setup)

    def _read_creg(self, cr, rd=None):
        if cr == PRED:
            return sum(self._pread(i) << i for i in range(8))
        # The model keeps no cycle count, so a counter read takes the value
        # that the testbench's log shows written.
        if cr in (CYCLO, CYCHI) and self.trace is not None \
                and (self.index, rd) in self.trace.registers:
            return self.trace.registers[(self.index, rd)]
        if cr in (IFR, CYCLO, CYCHI):
            self.packet_flags.append(f'control register {cr} read has no model value')
            return 0
        return self.cr[cr]

    def _write_creg(self, cr, value):
        self.plog.c.append((cr, value))
        if cr == PRED:
            for i in range(8):
                self._swrite('p', i, value >> i & 1, LAT_SALU)
            return
        if cr == CSR:
            value &= 0x3F
        elif cr == IER:
            value &= 0xFFFF
        elif cr == ISTP:
            value &= ~(self.issue_w * 4 - 1) & MASK32
        elif cr == EBD:
            value &= 3
        elif cr == ECAUSE:
            value &= 0xF
        if cr in (LS0, LE0, LS1, LE1) and value >= self.itcm_bytes:
            name = 'LS' if cr in (LS0, LS1) else 'LE'
            self.packet_flags.append(f'MVC writes {value:#x} to {name}{LOOP_CREGS[cr]}, '
                                     f'at or above ITCM_BYTES')
        if cr in (LE0, LE1):
            self.loop_old_end[LOOP_CREGS[cr]] = (self.cr[cr], self.scalar_count)
        self.cr[cr] = value
        if cr in LOOP_CREGS:
            n = LOOP_CREGS[cr]
            self.loop_mvc_at[n] = self.scalar_count
            if cr in (LS0, LS1):
                self.loop_ls_at[n] = self.scalar_count
                self.first_pass_start[n] = None
                self.start_slot[n] = None
                self.unrecorded = True
            if cr in (LC0, LC1):
                self.single_pass[n] = False
            self._release()

    def _sync(self, mask, memory):
        named = {i for i in range(16) if mask >> i & 1}
        self._land_vector(only=named)
        for i in named:
            self.vext_ok[i] = True
        if memory:
            for marks in self.marks.values():
                marks[:] = False

    def _scalar_memory(self, access, loaded):
        op = access['op']
        f = op.f
        address, size = access['address'], access['size']
        in_dtcm = address < self.dtcm_bytes
        span = np.arange(address, address + size) if in_dtcm else None
        if access['write']:
            data = access['data']
            if in_dtcm:
                self._check_overlap('scalar store', span, ('vector_load', 'vector_store'))
                self.marks['scalar_store'][span] = True
                self.stores.append(('scalar', span,
                                    np.array([(data >> (8 * k)) & 0xFF for k in range(size)],
                                             dtype=np.uint8)))
        else:
            if in_dtcm:
                self._check_overlap('scalar load', span, ('vector_store',))
                self.marks['scalar_load'][span] = True
            value = loaded if f['z'] else sign_extend(loaded, 8 * size)
            self._swrite('r', f['rd'], value & MASK32, LAT_SLOAD)
        if access['post'] is not None:
            self._swrite('r', f['ra'], access['post'], LAT_SALU)

    def _check_overlap(self, what, span, others):
        for other in others:
            if self.marks[other][span].any():
                self.packet_flags.append(f'{what} overlaps a {other.replace("_", " ")} '
                                         f'with no SYNC m between')
                return

    def _vext(self, op):
        f = op.f
        vs = f['vs']
        size = 1 << f['size']
        if not self.vext_ok[vs]:
            self.packet_flags.append(f'VEXT of v{vs} outside its SYNC window')
        elif not self.v_written[vs]:
            self.packet_flags.append(f'v{vs} read before it was ever written')
        index = self._sread(f['rb']) % (self.vbytes // size)
        raw = int.from_bytes(self.v[vs][index * size:(index + 1) * size].tobytes(), 'little')
        value = raw if f['z'] else sign_extend(raw, 8 * size)
        self._swrite('r', f['rd'], value & MASK32, LAT_SLOAD)

    def _apply_stores(self):
        if not self.stores:
            return
        owners = set()
        for _, span, data in self.stores:
            twice = owners.intersection(span.tolist())
            if twice:
                self.packet_flags.append(f'two stores of the packet write byte {min(twice):#x}')
            owners.update(span.tolist())
        for _, span, data in self.stores:
            self.dtcm[span] = data
            for address, byte in zip(span.tolist(), data.tolist()):
                self.plog.m.append((address, byte))

    # NEXT PC, LOOPS AND BRANCHES
    def _next_pc(self, packet, ops, branch_target, returns, setup):
        pc = packet.address
        next_pc = self._wrap(pc + 4 * packet.size)

        self._check_first_pass(pc, packet.size, (0, 1))

        # A count of 0 or 1 falls through, so LOOP1 is only handled after LOOP0 did.
        back_edge = False
        for n, (lc, ls, le) in enumerate(LOOP_REGS):
            old_end = self.loop_old_end[n]
            if old_end is not None and pc == old_end[0] != self.cr[le] and self.cr[lc] \
                    and self.scalar_count - old_end[1] < LOOP_RULE_DISTANCE:
                self.packet_flags.append(f'MVC to LE{n} fewer than 3 packets before its old '
                                         f'end packet')
            if pc == self.cr[le]:
                self.first_pass_start[n] = None
            if back_edge or pc != self.cr[le]:
                continue
            self._check_loop_rules(n, bool(self.cr[lc]))
            if self.single_pass[n]:
                self.single_pass[n] = False
                self._release()
            if not self.cr[lc]:
                continue
            self.cr[lc] -= 1
            if self.cr[lc]:
                next_pc = self.cr[ls]
                back_edge = True
                self.back_edge_to = n
            else:
                self._release()

        if self.branch is not None:
            self.branch.left -= 1
            if self.branch.left == 0:
                next_pc = self.branch.target
                rearm, serial = self.branch.rearm, self.branch.serial
                self.redirect_mark = max(self.redirect_mark, serial)
                self.entry_allow = None
                if self.branch.returns and self._covered(next_pc):
                    self.unrecorded = True
                self.branch = None
                if rearm:
                    self.branch = Branch(self._wrap(rearm[0] & ~3), rearm[1], serial=serial)
                    self.shadow_left = rearm[1] + 1

        if self.shadow_left:
            self.shadow_left -= 1
        if any(op.name in BRANCH_OPS for op in ops):
            self.shadow_left = BRANCH_DELAY
        if branch_target is not None:
            self.branch = Branch(branch_target, BRANCH_DELAY, serial=self.write_serial,
                                 returns=bool(returns))
            if returns:
                self._return(returns)

                # The return reloads fetch from the committed loop registers,
                # which lifts the distance rule of an earlier move to LS.
                self.loop_ls_at = [None, None]

        if setup is not None:
            n, count, start, end = setup
            other = self._active(1 - n)
            inner = other is not None and self._in_body(pc, other)
            lc, ls, le = LOOP_REGS[n]
            self.cr[lc], self.cr[ls], self.cr[le] = count, start, end
            self.single_pass[n] = count == 0
            self.loop_setup_at[n] = self.scalar_count
            self.loop_old_end[n] = None
            self.first_pass_start[n] = start
            self._check_first_pass(pc, packet.size, (n,))
            self.start_slot[n] = None
            # An inner setup does not end a pass that records nothing, only the
            # back-edge of the outermost live loop does.
            if not inner:
                self.unrecorded = False
            self._release()

        self.pc = next_pc

    def _return(self, kind):
        csr = self.cr[CSR]
        if kind == 1:
            csr = (csr & ~GIE) | (GIE if csr & PGIE else 0)
        elif kind == 2:
            csr = ((csr & ~GIE) | (GIE if csr & NPGIE else 0)) & ~NMI_ACTIVE
        else:
            csr = ((csr & ~GIE) | (GIE if csr & EPGIE else 0)) & ~EXC_ACTIVE
            if self.cr[EBD]:
                self.branch.rearm = (self.cr[EBT], self.cr[EBD])
        self.cr[CSR] = csr

    def _check_first_pass(self, pc, size, loops):
        """Flags a first pass that reaches its loop start inside a packet."""
        for n in loops:
            start = self.first_pass_start[n]
            if start is None:
                continue
            offset = (start - pc) % self.itcm_bytes
            if offset < 4 * size:
                if offset:
                    self.packet_flags.append(f'LOOP{n} start is not the first op of a packet')
                self.first_pass_start[n] = None

    def _check_loop_rules(self, n, counting):
        setup = self.loop_setup_at[n]
        if setup is not None and self.scalar_count - setup < LOOP_RULE_DISTANCE:
            self.packet_flags.append(f'LOOP{n} end packet fewer than 3 packets after its setup')
        moved = self.loop_mvc_at[n]
        if counting and moved is not None and self.scalar_count - moved < LOOP_RULE_DISTANCE:
            self.packet_flags.append(f'MVC to a LOOP{n} register fewer than 3 packets before '
                                     f'its end packet')
        elif counting and self.loop_ls_at[n] is not None \
                and self.scalar_count - self.loop_ls_at[n] < LS_MOVE_DISTANCE:
            self.packet_flags.append(f'MVC to LS{n} fewer than 7 packets before its end packet')

    # VECTOR SIDE
    def _vread(self, idx):
        if any(e.kind == 'v' and e.idx == idx for e in self.vector_shadow):
            self.packet_flags.append(f'v{idx} read inside the shadow of a pending write')
        elif not self.v_written[idx]:
            self.packet_flags.append(f'v{idx} read before it was ever written')
        return self.v[idx].copy()

    def _lpread(self, idx):
        if any(e.kind == 'lp' and e.idx == idx for e in self.vector_shadow):
            self.packet_flags.append(f'lp{idx} read inside the shadow of a pending write')
        elif not self.lp_written[idx]:
            self.packet_flags.append(f'lp{idx} read before it was ever written')
        return self.lp[idx].copy()

    def _accread(self, idx, slices=(0, 1, 2)):
        if not all(self.acc_written[idx][s] for s in slices):
            self.packet_flags.append(f'a{idx} read before it was ever written')
        return self.acc[idx].copy()

    def _vwrite(self, kind, idx, value, latency):
        self._pending(self.vector_pending, self.vector_count, kind, idx, value, latency,
                      self.packet_flags)
        if kind == 'v':
            self.vext_ok[idx] = False
            self.plog.v.append((idx, vo.vector_hex(value)))
        else:
            self.plog.lp.append((idx, vo.lane_predicate_hex(value)))

    def _accwrite(self, idx, value, slices=(0, 1, 2)):
        self.acc[idx] = vo.wrap_acc(value)
        for s in slices:
            self.acc_written[idx][s] = True
        self.plog.a.append((idx, vo.acc_hex(self.acc[idx])))

    def _vector_packet(self, ops, passes, scalar):
        self._land_vector(self.vector_count)
        self.vector_shadow = list(self.vector_pending)
        live = [(op, scalar.get(i, {})) for i, op in enumerate(ops) if passes[i] and op.is_vector]

        # Loads of both VLS slots read memory before either store
        for op, values in live:
            if op.name in ('vld', 'vlds'):
                self._vector_load(op, values)
        for op, values in live:
            if op.unit == VALU:
                self._valu(op, values)
            elif op.unit == VMAC:
                self._vmac(op, values)
            elif op.name not in ('vld', 'vlds'):
                self._vector_store(op, values)
        self.vector_count += 1

    def _valu(self, op, values):
        f = op.f
        name = op.name
        nbytes = self.vbytes
        if name == 'varith':
            result = vo.varith(self._vread(f['va']), self._vread(f['vb']), f['t'], f['s'], f['fn'])
        elif name == 'variths':
            result = vo.varith_scalar(self._vread(f['va']), values['rs'], f['t'], f['s'], f['fn'])
        elif name == 'vshi':
            result = vo.vshift(self._vread(f['va']), f['sh'], f['t'], f['kind'], f['rnd'])
        elif name == 'vshr':
            result = vo.vshift(self._vread(f['va']), values['rs'], f['t'], f['kind'], f['rnd'])
        elif name == 'vcmp':
            bits = vo.vcompare(self._vread(f['va']), self._vread(f['vb']), f['t'], f['cond'])
            self._vwrite('lp', f['lpd'], bits, LAT_VALU)
            return
        elif name == 'vcmps':
            other = vo.scalar_operand(values['rs'], f['t'], nbytes)
            bits = vo.vcompare(self._vread(f['va']), other, f['t'], f['cond'])
            self._vwrite('lp', f['lpd'], bits, LAT_VALU)
            return
        elif name == 'vlogic':
            b = self._vread(f['vb']) if f['fn'] != 4 else None
            a = self._vread(f['va'])
            result = vo.vlogic(a, a if b is None else b, f['fn'])
        elif name == 'vsel':
            select = self._lpread(f['lp'])
            result = np.where(select, self._vread(f['va']), self._vread(f['vb'])).astype(np.uint8)
        elif name == 'vbcst':
            result = vo.vbroadcast(values['rs'], f['t'], nbytes)
        elif name == 'vshuf':
            result = vo.vshuffle(self._vread(f['va']), self._vread(f['vb']), f['t'])
        elif name == 'vwin':
            result = vo.vwindow(self._vread(f['va']), self._vread(f['vb']), values['rs'])
        elif name == 'vlpmov':
            if f['dir'] == 0:
                bits = self._lpread(f['lp'])
                result = np.zeros(nbytes, dtype=np.uint8)
                packed = np.packbits(bits.astype(np.uint8), bitorder='little')
                result[:len(packed)] = packed
            else:
                source = self._vread(f['v'])
                bits = np.unpackbits(source[:nbytes // 8], bitorder='little').astype(bool)
                self._vwrite('lp', f['lp'], bits, LAT_VALU)
                return
            self._vwrite('v', f['v'], result, LAT_VALU)
            return
        elif name == 'vlplog':
            a = self._lpread(f['lpa'])
            b = a if f['fn'] in (4, 5) else self._lpread(f['lpb'])
            self._vwrite('lp', f['lpd'], vo.plogic(a, b, f['fn']), LAT_VALU)
            return
        else:
            raise AssertionError(name)
        self._vwrite('v', f['vd'], result, LAT_VALU)

    def _vmac(self, op, values):
        f = op.f
        name = op.name
        if name == 'vmova':
            acc = self._accread(f['ac'])
            self._vwrite('v', f['vd'], vo.move_out(acc, f['sh'], f['rnd'], f['s']), LAT_VMAC)
            if f['clr']:
                self._accwrite(f['ac'], np.zeros(self.mac_lanes, dtype=np.int64))
            return
        if name == 'vaccr':
            if f['dir'] == 0:
                acc = self._accread(f['ac'], (f['slice'],))
                self._vwrite('v', f['v'], vo.slice_out(acc, f['slice']), LAT_VMAC)
            else:
                vector = self._vread(f['v'])
                # A slice write keeps the other two slices, so it reads them.
                others = tuple(s for s in range(3) if s != f['slice'])
                acc = self._accread(f['ac'], others)
                self._accwrite(f['ac'], vo.slice_in(acc, f['slice'], vector))
            return

        a = self._vread(f['va'])
        b = self._vread(f['vb']) if 'vb' in f else None
        products = vo.mac_products(name, a, b, values.get('rs', 0), values.get('rs', 0),
                                   f.get('cj', 0))
        if f['ow']:
            self._accwrite(f['ac'], products)
        else:
            self._accwrite(f['ac'], self._accread(f['ac']) + products)

    def _vector_addresses(self, op, values):
        f = op.f
        nbytes = self.vbytes
        esize = 1 << f['e']
        base = values['ra']
        if op.name in ('vlds', 'vsts'):
            stride = signed32(values['rs'])
            starts = base + stride * np.arange(nbytes // esize, dtype=np.int64)
            span = (starts[:, None] + np.arange(esize)).reshape(-1)
            return span % self.dtcm_bytes, None
        offset = f['off'] * esize
        address = base if f['pi'] else base + offset
        span = (address + np.arange(nbytes, dtype=np.int64)) % self.dtcm_bytes
        post = (base + offset) & MASK32 if f['pi'] else None
        return span, post

    def _vector_load(self, op, values):
        span, post = self._vector_addresses(op, values)
        self._check_overlap('vector load', span, ('scalar_store',))
        self.marks['vector_load'][span] = True
        self._vwrite('v', op.f['vd'], self.dtcm[span].copy(), LAT_VLOAD)
        if post is not None:
            self._swrite('r', op.f['ra'], post, LAT_SALU)

    def _vector_store(self, op, values):
        f = op.f
        span, post = self._vector_addresses(op, values)
        data = self._vread(f['vs'])
        if op.name == 'vstm':
            select = self._lpread(f['lp'])
            span, data = span[select], data[select]
        if op.name == 'vsts':
            values, counts = np.unique(span, return_counts=True)
            if (counts > 1).any():
                self.packet_flags.append(f'two elements of the VSTS write byte '
                                         f'{int(values[counts > 1].min()):#x}')
        self._check_overlap('vector store', span, ('scalar_load', 'scalar_store'))
        self.marks['vector_store'][span] = True
        self.stores.append(('vector', span, data))
        if post is not None:
            self._swrite('r', f['ra'], post, LAT_SALU)

    # LOG
    def _write_log(self, pc):
        n = self.index
        out = [f'{n} @ {pc:08x}']
        if self.trace is not None:
            out.append(f'{n} O ' + ' '.join(f'{word:08x}' for word in self.ran_words))
        log = self.plog
        out += [f'{n} R {idx} {value & MASK32:08x}' for idx, value in sorted(log.r, key=_idx)]
        out += [f'{n} P {idx} {value}' for idx, value in sorted(log.p, key=_idx)]
        out += [f'{n} C {idx} {value & MASK32:08x}' for idx, value in sorted(log.c, key=_idx)]
        out += [f'{n} V {idx} {text}' for idx, text in sorted(log.v, key=_idx)]
        out += [f'{n} L {idx} {text}' for idx, text in sorted(log.lp, key=_idx)]
        out += [f'{n} A {idx} {text}' for idx, text in sorted(log.a, key=_idx)]
        out += [f'{n} M {address:08x} {byte:02x}' for address, byte in sorted(log.m, key=_idx)]
        self.log += out


def _idx(item):
    return item[0]


# IMAGES AND REPLAY
def read_image(path, word_bytes=None):
    """A .bin file as is, or a hex file with one little-endian word per line."""
    path = Path(path)
    if path.suffix == '.bin':
        return path.read_bytes()
    if word_bytes is None:
        for line in path.read_text().splitlines():
            line = line.split('//')[0].strip()
            if line and not line.startswith('@'):
                word_bytes = len(line) // 2
                break
    return isa.read_hex(path, word_bytes or 4)


def write_image(path, image, word_bytes=4):
    path = Path(path)
    if path.suffix == '.bin':
        path.write_bytes(bytes(image))
    else:
        isa.write_hex(path, bytes(image), word_bytes)


def read_replay(path):
    """Interrupt entries and bus errors taken from a write log."""
    entries = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) >= 4 and fields[1] == 'I':
            entries.append(('irq', int(fields[0]), int(fields[2])))
        elif len(fields) >= 4 and fields[1] == 'X' and int(fields[2]) == BUS_ERROR:
            entries.append(('bus_error', int(fields[0])))
    return entries


def run(itcm, dtcm, build='small', boot=0, stop=None, replay=(), max_packets=1_000_000,
        **params):
    return Model(build, **params).run(itcm, dtcm, boot, stop, replay, max_packets)


# COMMAND LINE
def main(argv=None):
    parser = argparse.ArgumentParser(description='Stackyard-DSP reference model')
    parser.add_argument('--build', default='small', choices=sorted(isa.BUILDS))
    parser.add_argument('--issue-w', type=int)
    parser.add_argument('--vlen', type=int)
    parser.add_argument('--n-salu', type=int)
    parser.add_argument('--itcm-bytes', type=int)
    parser.add_argument('--dtcm-bytes', type=int)
    parser.add_argument('--itcm', required=True, help='ITCM image (.hex or .bin)')
    parser.add_argument('--dtcm', help='DTCM image (.hex or .bin)')
    parser.add_argument('--boot', type=lambda text: int(text, 0), default=0)
    parser.add_argument('--stop', type=lambda text: int(text, 0), required=True)
    parser.add_argument('--replay', help='write log whose I and bus-error X lines are replayed')
    parser.add_argument('--max-packets', type=int, default=1_000_000)
    parser.add_argument('--log', required=True, help='write log output')
    parser.add_argument('--dtcm-out', help='final DTCM image (.hex or .bin)')
    parser.add_argument('--quiet', action='store_true')
    args = parser.parse_args(argv)

    model = Model(args.build, issue_w=args.issue_w, vlen=args.vlen, n_salu=args.n_salu,
                  itcm_bytes=args.itcm_bytes, dtcm_bytes=args.dtcm_bytes, quiet=args.quiet)
    itcm = read_image(args.itcm)
    dtcm = read_image(args.dtcm) if args.dtcm else b''
    replay = read_replay(args.replay) if args.replay else ()
    result = model.run(itcm, dtcm, args.boot, args.stop, replay, args.max_packets)

    Path(args.log).write_text(result.log_text())
    if args.dtcm_out:
        write_image(args.dtcm_out, result.dtcm)
    print(f'model: {result.packets} packets, ended by {result.reason}, '
          f'{len(result.flags)} flags')
    if result.reason == 'max packets':
        return 3
    return 2 if result.flags else 0


if __name__ == '__main__':
    sys.exit(main())
