from dv.model import isa
from dv.model.decode import CTL, SALU, SLS, VALU, VLS, VMAC, decode


def unit_limits(params):
    return {SALU: params['n_salu'], CTL: 1, SLS: 1, VALU: 1, VMAC: 1, VLS: 2}


class _AnyLabel(dict):
    def __contains__(self, name):
        return True

    def __missing__(self, name):
        return 0


def _word(op):
    """The op word, with label fields resolved to zero for a Ref."""
    return op.build(0, _AnyLabel()) if isinstance(op, isa.Ref) else op


def effects(word):
    """(unit, reads, writes) of one op word; writes are (register, latency) pairs."""
    op = decode(_word(word))
    f = op.f
    name = op.name
    reads, writes = [], []

    def r(field):
        reads.append(('r', f[field]))

    def v(field):
        reads.append(('v', f[field]))

    if op.guarded:
        reads.append(('p', op.guard_pred))

    # scalar side
    if name == 'alu':
        r('ra')
        if f['fn'] != 14:
            r('rb')
        writes.append((('r', f['rd']), 1))
    elif name in ('addi', 'andi', 'shi'):
        r('ra')
        writes.append((('r', f['rd']), 1))
    elif name == 'movk':
        writes.append((('r', f['rd']), 1))
    elif name == 'mvkh':
        r('rd')
        writes.append((('r', f['rd']), 1))
    elif name == 'cmp':
        r('ra')
        r('rb')
        writes.append((('p', f['pd']), 1))
    elif name == 'cmpi':
        r('ra')
        writes.append((('p', f['pd']), 1))
    elif name == 'plog':
        reads += [('p', f['pa']), ('p', f['pb'])]
        writes.append((('p', f['pd']), 1))
    elif name == 'ld':
        r('ra')
        writes.append((('r', f['rd']), 3))
        if f['pi']:
            writes.append((('r', f['ra']), 1))
    elif name == 'st':
        r('ra')
        r('rs')
        if f['pi']:
            writes.append((('r', f['ra']), 1))
    elif name == 'vext':
        r('rb')
        reads.append(('x', f['vs']))
        writes.append((('r', f['rd']), 3))

    # vector side
    elif name in ('varith', 'vshuf', 'vwin', 'vcmp', 'vsel'):
        v('va')
        v('vb')
        if name == 'vwin':
            r('rs')
        if name == 'vsel':
            reads.append(('lp', f['lp']))
        if name == 'vcmp':
            writes.append((('lp', f['lpd']), 2))
        else:
            writes.append((('v', f['vd']), 2))
    elif name in ('variths', 'vshr', 'vcmps'):
        v('va')
        r('rs')
        writes.append((('lp', f['lpd']) if name == 'vcmps' else ('v', f['vd']), 2))
    elif name == 'vshi':
        v('va')
        writes.append((('v', f['vd']), 2))
    elif name == 'vlogic':
        v('va')
        if f['fn'] != 4:
            v('vb')
        writes.append((('v', f['vd']), 2))
    elif name == 'vbcst':
        r('rs')
        writes.append((('v', f['vd']), 2))
    elif name == 'vlplog':
        reads += [('lp', f['lpa']), ('lp', f['lpb'])]
        writes.append((('lp', f['lpd']), 2))
    elif name == 'vlpmov':
        if f['dir'] == 0:
            reads.append(('lp', f['lp']))
            writes.append((('v', f['v']), 2))
        else:
            v('v')
            writes.append((('lp', f['lp']), 2))
    elif name in ('vmac', 'vmacs', 'vmacb', 'vdot8', 'vcmul'):
        v('va')
        if 'vb' in f:
            v('vb')
        if 'rs' in f:
            r('rs')
    elif name == 'vmova':
        writes.append((('v', f['vd']), 4))
    elif name == 'vaccr':
        if f['dir'] == 0:
            writes.append((('v', f['v']), 4))
        else:
            v('v')
    elif name in ('vld', 'vlds'):
        r('ra')
        writes.append((('v', f['vd']), 4))
        if f.get('pi'):
            writes.append((('r', f['ra']), 1))
    elif name in ('vst', 'vsts', 'vstm'):
        r('ra')
        v('vs')
        if name == 'vstm':
            reads.append(('lp', f['lp']))
        if f.get('pi'):
            writes.append((('r', f['ra']), 1))
    elif name in ('loop', 'mvc'):
        reads.append(('r', f['rc'] if name == 'loop' else f['r']))
    elif name not in ('nop', 'sync', 'loopi'):
        raise ValueError(f'{name} has no place in straight-line code')
    return op.unit, reads, writes


class Straight:
    """In-order list scheduler for straight-line code around the loops.

    Every op goes into the earliest packet, at or after the previous op's
    packet, where its unit is free and its operands have landed. A packet that
    ends up without a vector op gets the filler, so vector latencies can be
    counted in packets.
    """

    def __init__(self, params, filler):
        self.limits = unit_limits(params)
        self.issue_w = params['issue_w']
        self.filler = filler
        self.packets = []
        self.ready = {}   # register -> first packet that sees its last write
        self.synced = set()
        self.cursor = 0

    def _packet(self, index):
        while len(self.packets) <= index:
            self.packets.append([])
        return self.packets[index]

    def _fits(self, index, unit, writes):
        ops = self._packet(index)
        units = [u for u, *_ in ops] + [unit]
        vector = any(u in (VALU, VMAC, VLS) for u in units)
        if len(units) + (0 if vector else 1) > self.issue_w:
            return False
        if units.count(unit) > self.limits[unit]:
            return False
        taken = {register for _, _, _, w in ops for register, _ in w}
        return not any(register in taken for register, _ in writes)

    def pending(self, registers, index):
        """Registers still written by earlier code, seen from packet index on."""
        for register in registers:
            self.ready[register] = max(index, self.ready.get(register, 0))
        return self

    def add(self, *words):
        for word in words:
            self._add(word)
        return self

    def _add(self, word):
        unit, reads, writes = effects(word)
        name = decode(_word(word)).name
        if name == 'sync':
            # vector ops of the SYNC's own packet are forwarded after it
            index = self.cursor
            if any(u in (VALU, VMAC, VLS) for u, *_ in self._packet(index)):
                index += 1
            while not self._fits(index, CTL, []):
                index += 1
            mask = decode(word).f['mask']
            self.synced = {n for n in range(16) if mask >> n & 1}
            for n in self.synced:
                self.ready[('v', n)] = min(self.ready.get(('v', n), 0), index + 1)
            self._packet(index).append((CTL, word, [], []))
            self.cursor = index + 1
            return
        index = self.cursor
        for register in reads:
            if register[0] == 'x':
                if register[1] not in self.synced:
                    raise ValueError(f'VEXT of v{register[1]} without a SYNC naming it')
                continue
            index = max(index, self.ready.get(register, 0))
        while True:
            lands = [(register, index + latency) for register, latency in writes]
            if all(land > self.ready.get(register, -1) or self.ready.get(register, -1) <= index
                   for register, land in lands) and self._fits(index, unit, writes):
                break
            index += 1
        for register, land in lands:
            if register[0] == 'v':
                self.synced.discard(register[1])
            self.ready[register] = max(land, self.ready.get(register, 0))
        self._packet(index).append((unit, word, reads, writes))
        self.cursor = index

    def emit(self, program):
        """Places the packets, padded until every write has landed."""
        self._packet(max(self.ready.values(), default=0) - 1)
        for ops in self.packets:
            words = [word for _, word, _, _ in ops]
            if not any(unit in (VALU, VMAC, VLS) for unit, *_ in ops):
                words.append(self.filler)
            program.emit(isa.packet(words))
        self.packets = []
        self.ready = {}
        self.cursor = 0


# LANE REDUCTIONS
def rotations(vbytes, element):
    """Byte rotations that fold a vector onto itself, largest first."""
    shifts = []
    step = vbytes // 2
    while step >= element:
        shifts.append(step)
        step //= 2
    return shifts
