import random

from dv.model import isa
from dv.model.decode import UNIT_OF_CLASS, VECTOR_UNITS
from dv.tests.common import Case, SCRATCH_V, const, emit, finish, load_vectors, nops, pattern, \
    program, vector_fill, words

SOURCES = 0x1000     # v1, v2 and the VEXT source v14
TABLE = 0x2000       # r1: pointer table above, scalar results below
POINTED = 0x2100     # words the table points at
WALK = 0x2200        # r11: words read by the post-incrementing load
STORES_A = 0x3000    # r9: vector results
STORES_B = 0x3400    # r23: vector results
SCALAR_WALK = 0x5000  # r5: vectors read by VLD with post-increment
VECTOR_WALK = 0x6000  # r31: vectors read by VLD with post-increment
TRAFFIC = (0x7000, 0x400)
BANK = 3
MODES = ('dense', 'bubbles', 'strided', 'sync')
CHAIN_VREGS = (4, 7, 8, 10, 11, 12, 13)


def unit(op):
    return UNIT_OF_CLASS[(op >> 22) & 7]


def copy(vd, vs):
    return isa.vlogic(vd, vs, vs, 'or')


# PLACEMENT
class Block:
    """Packets in which chains of producer and consumer ops are placed at fixed distances.

    Scalar distances count packets and vector distances count vector packets,
    which are the packets for which vector_slot() holds. Every vector packet
    gets a filler op if no chain puts a vector op into it.
    """

    def __init__(self, params, vector_slot):
        self.limits = {'salu': params['n_salu'], 'ctl': 1, 'sls': 1, 'valu': 1, 'vmac': 1,
                       'vls': 2}
        self.issue_w = params['issue_w']
        self.vector_slot = vector_slot
        self.packets = []

    def _packet(self, index):
        while len(self.packets) <= index:
            self.packets.append([])
        return self.packets[index]

    def _vector_packet(self, index):
        """Packet number of vector packet index."""
        found = -1
        packet = 0
        while True:
            if self.vector_slot(packet):
                found += 1
                if found == index:
                    return packet
            packet += 1

    def _fits(self, packet, ops):
        present = self._packet(packet)
        if any(unit(op) in VECTOR_UNITS for op in ops) and not self.vector_slot(packet):
            return False
        merged = present + ops
        # one place stays free for the filler op of a vector packet
        if len(merged) + (1 if self.vector_slot(packet) else 0) > self.issue_w:
            return False
        for name, limit in self.limits.items():
            if sum(unit(op) == name for op in merged) > limit:
                return False
        return True

    def place(self, chain, vector=False, earliest=0):
        """chain maps a distance to a list of ops; returns the packet of distance 0."""
        lowest = min(chain)
        start = max(earliest, -lowest)
        while True:
            where = {distance: (self._vector_packet(start + distance) if vector
                                else start + distance) for distance in chain}
            if all(self._fits(where[distance], chain[distance]) for distance in chain):
                for distance, ops in chain.items():
                    self._packet(where[distance]).extend(ops)
                return where[0]
            start += 1

    def reserve(self, packet, ops):
        self._packet(packet).extend(ops)

    def emit(self, prog):
        for index, ops in enumerate(self.packets):
            ops = list(ops)
            if self.vector_slot(index) and not any(unit(op) in VECTOR_UNITS for op in ops):
                ops.append(isa.vbcst(SCRATCH_V, 0, 'i32'))
            emit(prog, *(ops or [isa.nop()]))


# CHAINS
def scalar_chains(params, block_index):
    """Scalar-side results, each read at its latency and one packet later."""
    vbytes = params['vlen'] // 8
    return [
        # SALU result into an ALU operand and into a vector op's scalar operand
        {0: [isa.addi(20, 20, 0xB5)], 1: [isa.addi(21, 20, 0)], 2: [isa.vbcst(12, 20, 'i32')]},
        # predicate into a guard and a PLOG source
        {0: [isa.plog(1, 1, 0, 'not')], 1: [isa.addi(24, 24, 1, g=('p', 1))],
         2: [isa.plog(2, 1, 0, 'mov')]},
        # MVC to a control register, MVC out of it, and the scalar MVC result
        {0: [isa.addi(27, 27, 0x51)], 1: [isa.mvc_to('epc', 27)],
         2: [isa.mvc_from(28, 'epc'), isa.addi(29, 27, 0)],
         3: [isa.mvc_from(30, 'epc'), isa.addi(25, 28, 0)], 4: [isa.addi(26, 28, 0)]},
        # post-increment and load result of one load, the load result as store data
        {0: [isa.ld(10, 11, 1, size=2, pi=True)], 1: [isa.addi(12, 11, 0)],
         2: [isa.addi(13, 11, 0)], 3: [isa.addi(14, 10, 0)], 4: [isa.st(10, 1, -1)]},
        # loaded pointer used as an address at once
        {0: [isa.ld(15, 1, block_index)], 3: [isa.ld(16, 15, 0)], 4: [isa.addi(17, 15, 0)]},
        # VEXT after its SYNC
        {-2: [isa.addi(4, 4, 5)], -1: [isa.sync(1 << 14)],
         0: [isa.vext(18, 14, 4, block_index % 3, z=block_index % 2 == 1)],
         3: [isa.addi(19, 18, 0)], 4: [isa.st(18, 1, -2)]},
        # post-increment of a vector load
        {0: [isa.vld(9, 5, vbytes // 4, e=2, pi=True)], 1: [isa.addi(6, 5, 0)],
         2: [isa.st(5, 1, -3)]},
    ]


def vector_chains(params, block_index):
    """Vector-side results, each read at its latency and one vector packet later."""
    quarter = params['vlen'] // 32
    return [
        # VALU result into a store and a MAC operand
        {0: [isa.varith(4, 4, 1, 'i16', 0, 'add')], 2: [isa.vst(4, 9, 0, e=2)],
         3: [isa.vmac(1, 4, 2, ow=True)]},
        # permute result into a VALU operand and a store
        {0: [isa.vwin(7, 7, 1, 8)], 2: [copy(12, 7)], 3: [isa.vst(7, 23, 0, e=2)]},
        # move-out of a running sum
        {-1: [isa.vmac(0, 1, 2)], 0: [isa.vmova(10, 0, sh=4, rnd='hup', s=True)],
         4: [isa.vst(10, 9, quarter, e=2)], 5: [copy(12, 10)]},
        # accumulator slice out
        {-1: [isa.vmac(2, 2, 1)], 0: [isa.vaccr(0, 11, 2, block_index % 3)],
         4: [copy(12, 11)], 5: [isa.vmac(3, 11, 1, ow=True)]},
        # contiguous load
        {0: [isa.vld(13, 31, quarter, e=2, pi=True)], 4: [isa.vst(13, 23, quarter, e=2)],
         5: [copy(12, 13)]},
        # strided load on one bank, which holds vector issue by itself
        {0: [isa.vlds(8, 3, 2, 2)], 4: [copy(12, 8)], 5: [isa.vmac(4, 8, 2, ow=True)]},
        # lane predicate into a select and a move
        {0: [isa.vlplog(1, 1, 0, 'not')], 2: [isa.vsel(12, 1, 2, 1)], 3: [isa.vlpmov(0, 12, 1)]},
    ]


def chain_block(prog, params, mode, block_index, rng):
    if mode == 'bubbles':
        block = Block(params, lambda packet: packet % 2 == 0)
    else:
        block = Block(params, lambda packet: True)

    # stalls placed ahead of the chains
    if mode == 'strided':
        for packet in range(0, 48, 6):
            block.reserve(packet, [isa.vlds(3, 3, 2, 0)])
            block.reserve(packet + 3, [isa.vsts(1, 3, 2, 0)])
    if mode == 'sync':
        mask = sum(1 << reg for reg in CHAIN_VREGS)
        for packet in range(2, 48, 5):
            block.reserve(packet, [isa.sync(mask, m=True)])

    chains = [(chain, False) for chain in scalar_chains(params, block_index)]
    chains += [(chain, True) for chain in vector_chains(params, block_index)]
    rng.shuffle(chains)
    for chain, vector in chains:
        block.place(chain, vector)
    block.emit(prog)


# BRANCHES
def branch_section(prog, params):
    """Results read across the delay packets of B and BR while the queue is nearly full."""
    depth = params['vq_depth']

    # queue filled behind a one-bank strided load
    emit(prog, isa.vlds(3, 3, 2, 0))
    vector_fill(prog, depth - 2)

    emit(prog, isa.b('landing'), isa.addi(20, 20, 7), isa.ld(16, 1, 14),
         isa.varith(4, 4, 1, 'i16', 0, 'add'))
    emit(prog, isa.addi(21, 20, 0), isa.vbcst(SCRATCH_V, 0, 'i32'))
    emit(prog, isa.addi(22, 20, 0), copy(12, 4))
    emit(prog, isa.addi(17, 16, 0), isa.vst(4, 9, 0, e=2))
    emit(prog, isa.addi(21, 21, 1))  # skipped
    prog.label('landing')
    emit(prog, isa.br(16), isa.addi(19, 16, 0), isa.vlds(3, 3, 2, 0))
    emit(prog, isa.ld(10, 11, 1, size=2, pi=True), isa.vbcst(SCRATCH_V, 0, 'i32'))
    emit(prog, isa.addi(12, 11, 0), isa.vbcst(SCRATCH_V, 0, 'i32'))
    emit(prog, isa.addi(13, 11, 0), isa.vbcst(SCRATCH_V, 0, 'i32'))
    emit(prog, isa.addi(22, 22, 1))  # skipped
    prog.label('register_target')
    emit(prog, isa.addi(14, 10, 0), isa.b('after'))
    emit(prog, isa.st(10, 1, -4))
    nops(prog, 2)
    prog.label('after')


def build(params, seed=1):
    rng = random.Random(seed)
    prog = program(params)
    vbytes = params['vlen'] // 8
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    strided = params['dtcm_bytes'] // 2 + BANK * width
    blocks = [mode for _ in range(2) for mode in MODES]

    # data
    prog.data(SOURCES + 2 * vbytes, pattern(vbytes, seed + 7))
    prog.data(POINTED, pattern(4 * 16, seed + 3))
    prog.data(WALK, pattern(4 * 16, seed + 4))
    prog.data(SCALAR_WALK, pattern(vbytes * (len(blocks) + 1), seed + 5))
    prog.data(VECTOR_WALK, pattern(vbytes * (len(blocks) + 1), seed + 6))
    prog.data(strided - BANK * width, pattern(vbytes * row, seed + 8))

    # registers
    load_vectors(prog, params, 30, SOURCES, (1, 2), seed)
    const(prog, 30, SOURCES + 2 * vbytes)
    emit(prog, isa.vld(14, 30, 0))
    const(prog, 1, TABLE)
    const(prog, 2, row)
    const(prog, 3, strided)
    const(prog, 5, SCALAR_WALK)
    emit(prog, isa.movk(8, 3))
    const(prog, 9, STORES_A)
    const(prog, 11, WALK)
    const(prog, 23, STORES_B)
    const(prog, 31, VECTOR_WALK)
    emit(prog, isa.varith(4, 1, 2, 'i16', 0, 'sub'))
    emit(prog, isa.vlogic(7, 2, 1, 'xor'))
    emit(prog, isa.vcmp(1, 1, 2, 'i8', 'lt'))
    emit(prog, isa.vmac(0, 1, 1, ow=True))
    emit(prog, isa.vmac(2, 2, 2, ow=True))
    vector_fill(prog, 4)

    for index, mode in enumerate(blocks):
        prog.label(f'block_{index}_{mode}')
        chain_block(prog, params, mode, index, rng)
    nops(prog, 4)
    branch_section(prog, params)
    emit(prog, isa.sync(0xFFFF, m=True))
    finish(prog)

    # pointer table, with the BR target in entry 14
    table = [POINTED + 4 * k for k in range(14)] + [prog.labels['register_target']]
    prog.data(TABLE, words(table, 4))
    return Case(prog, traffic=TRAFFIC, plusargs=['+bg_beat_every=1'])
