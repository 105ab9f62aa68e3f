from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, pattern, program, trace

SOURCES = (1, 2, 3)  # pattern vectors that the stores write
BASE_REG, STRIDE_REG, VECTOR_BASE_REG = 10, 11, 12
SECOND_BASE_REG, SECOND_STRIDE_REG = 13, 14
LOAD_DESTINATIONS = range(4, 15)


def layout(params):
    bank_bytes = params['dtcm_bank_w'] // 8
    row_bytes = bank_bytes * params['dtcm_banks']
    return bank_bytes, row_bytes


def strides(params, esize):
    """One stride of every sign and size class, as 32-bit register values."""
    bank_bytes, row_bytes = layout(params)
    top = params['dtcm_bytes']
    return [
        1, esize, -esize, 0,
        bank_bytes, row_bytes // 2,
        row_bytes, -row_bytes, 2 * row_bytes, 3 * row_bytes + esize,
        3, 5, -7, 13 * esize,
        -(top // 2) - 3,          # large negative, wraps below offset 0
        (1 << 30) + esize,        # past the DTCM size, the same as esize modulo it
        -(1 << 31),               # every element at the base modulo the DTCM size
    ]


def bases(params, esize):
    """Aligned, unaligned, below the top with a wrap, and a register value past the DTCM."""
    top = params['dtcm_bytes']
    return [0x2000, 0x2003 if esize > 1 else 0x2001, top - 3 * esize - 1, 5,
            0xFFFFFFF0 + esize + 1]


def element_bytes(params, base, stride, esize):
    """Byte offsets of every element, in element order."""
    count = params['vlen'] // 8 // esize
    return [[(base + index * stride + byte) % params['dtcm_bytes'] for byte in range(esize)]
            for index in range(count)]


def load_rows(params, base, stride, esize):
    """Cycles after the address cycle of a strided load: the most rows one bank needs."""
    bank_bytes, row_bytes = layout(params)
    rows = {}
    for element in element_bytes(params, base, stride, esize):
        for address in element:
            rows.setdefault(address // bank_bytes % params['dtcm_banks'], set()).add(
                address // row_bytes)
    return max(len(needed) for needed in rows.values())


def self_overlaps(params, base, stride, esize):
    addresses = [address for element in element_bytes(params, base, stride, esize)
                 for address in element]
    return len(set(addresses)) != len(addresses)


def build(params):
    prog = program(params)
    prog.data(0, pattern(params['dtcm_bytes'], 11))
    load_vectors(prog, params, VECTOR_BASE_REG, 0x1000, SOURCES, seed=21)

    # Every strided op runs alone between two SYNC m packets, so the wait of
    # the second SYNC tracks the op's own bank cycles.
    loads, stores = [], []
    destination = 0
    emit(prog, isa.sync(m=True))
    for e, esize in enumerate((1, 2, 4)):
        for stride in strides(params, esize):
            for base in bases(params, esize):
                name = f'load_{len(loads)}'
                const(prog, BASE_REG, base)
                const(prog, STRIDE_REG, stride)
                prog.label(name)
                register = LOAD_DESTINATIONS[destination % len(LOAD_DESTINATIONS)]
                destination += 1
                emit(prog, isa.vlds(register, BASE_REG, STRIDE_REG, e))
                prog.label(f'{name}_sync')
                emit(prog, isa.sync(m=True))
                rows = load_rows(params, base, stride, esize)
                loads.append((name, f'base {base:08x}, stride {stride}, {esize}-byte elements, '
                              f'{rows} rows in one bank', 1 + rows))

    # Two strided loads of one packet run one after the other, and the second
    # pays its own address cycle.
    bank_bytes, row_bytes = layout(params)
    for e, esize in enumerate((1, 2, 4)):
        for stride in (row_bytes, -row_bytes, bank_bytes, 3 * esize, esize):
            for base in (0x2000, 0x2000 + 2 * esize + 1):
                name = f'load_{len(loads)}'
                other = base + 5 * row_bytes
                const(prog, BASE_REG, base)
                const(prog, STRIDE_REG, stride)
                const(prog, SECOND_BASE_REG, other)
                const(prog, SECOND_STRIDE_REG, -stride)
                prog.label(name)
                registers = [LOAD_DESTINATIONS[(destination + k) % len(LOAD_DESTINATIONS)]
                             for k in range(2)]
                destination += 2
                emit(prog, isa.vlds(registers[0], BASE_REG, STRIDE_REG, e),
                     isa.vlds(registers[1], SECOND_BASE_REG, SECOND_STRIDE_REG, e))
                prog.label(f'{name}_sync')
                emit(prog, isa.sync(m=True))
                rows = (load_rows(params, base, stride, esize),
                        load_rows(params, other, -stride, esize))
                loads.append((name, f'pair from {base:08x} stride {stride} and {other:08x} stride '
                              f'{-stride}, {esize}-byte elements, {rows[0]} and {rows[1]} rows in '
                              f'one bank', 2 + sum(rows)))

    # Stores whose elements do not overlap one another, each checked by the
    # final DTCM contents and read back by a load of the same shape.
    for e, esize in enumerate((1, 2, 4)):
        for stride in strides(params, esize):
            for base in bases(params, esize):
                if self_overlaps(params, base, stride, esize):
                    continue
                source = SOURCES[len(stores) % len(SOURCES)]
                const(prog, BASE_REG, base)
                const(prog, STRIDE_REG, stride)
                emit(prog, isa.vsts(source, BASE_REG, STRIDE_REG, e))
                register = LOAD_DESTINATIONS[destination % len(LOAD_DESTINATIONS)]
                destination += 1
                emit(prog, isa.vlds(register, BASE_REG, STRIDE_REG, e))
                emit(prog, isa.sync(m=True))
                stores.append((base, stride, esize))
    finish(prog)
    labels = prog.labels

    # The SYNC after each load packet waits one cycle more for each further
    # address cycle or row that one bank needs.
    def sim_check(case_dir, result, params):
        commits = {}
        for cycle, kind, _, pc in trace(case_dir):
            if kind == 'commit':
                commits.setdefault(pc, []).append(cycle)
        waits = []
        problems = []
        for name, text, cycles in loads:
            first, second = commits.get(labels[name], []), commits.get(labels[f'{name}_sync'], [])
            if len(first) != 1 or len(second) != 1:
                problems.append(f'{name} committed {len(first)} times, its SYNC {len(second)} times')
                continue
            waits.append((second[0] - first[0] - cycles, name, text))
        if not waits:
            return problems + ['no strided load was timed']
        offsets = [wait[0] for wait in waits]
        usual = max(set(offsets), key=offsets.count)
        for offset, name, text in waits:
            if offset != usual:
                problems.append(f'{name} ({text}) took {offset - usual:+d} cycles against the '
                                f'other strided loads')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
