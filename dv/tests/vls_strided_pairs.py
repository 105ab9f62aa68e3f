from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, pattern, program
from dv.tests.vls_strides import element_bytes, layout, self_overlaps

SOURCES = (1, 2, 3)
LOAD_DESTINATIONS = range(4, 15)
FIRST_BASE, FIRST_STRIDE, SECOND_BASE, SECOND_STRIDE = 20, 21, 22, 23
AREA = 0x2000  # bases of the pairs


def span(params, op, base, stride, esize):
    if op in ('vld', 'vst'):
        return {(base + offset) % params['dtcm_bytes'] for offset in range(params['vlen'] // 8)}
    return {address for element in element_bytes(params, base, stride, esize)
            for address in element}


def pairs(params):
    """(first op, second op, element size, first base, first stride, second base, second stride).

    The two ops of most pairs want the same banks, and the load and store pairs
    also touch the same bytes.
    """
    bank_bytes, row_bytes = layout(params)
    top = params['dtcm_bytes']
    result = []
    for esize in (1, 2, 4):
        for stride in (row_bytes, -row_bytes, 2 * row_bytes, bank_bytes, esize, 3 * esize + 2,
                       -(top // 2) - row_bytes):
            base = AREA + 3 * esize
            other = base + row_bytes * 5  # the banks of base, other rows
            result += [
                ('vlds', 'vlds', esize, base, stride, other, stride),
                ('vlds', 'vsts', esize, base, stride, base, stride),
                ('vsts', 'vlds', esize, base, stride, base, stride),
                ('vsts', 'vsts', esize, base, stride, apart(params, base, stride, esize),
                 stride),
                ('vsts', 'vsts', esize, base, 2 * row_bytes, base + row_bytes, 2 * row_bytes),
                ('vld', 'vlds', esize, other, 0, base, stride),
                ('vlds', 'vst', esize, base, stride, other, 0),
                ('vsts', 'vld', esize, top - 2 * esize - 1, stride, base, 0),
            ]
    return result


def apart(params, base, stride, esize):
    """The nearest base from which a second store of the same stride misses the first."""
    bank_bytes, _ = layout(params)
    first = span(params, 'vsts', base, stride, esize)
    for offset in [esize * k for k in range(1, 8)] + [bank_bytes * k for k in range(1, 64)]:
        if not first & span(params, 'vsts', base + offset, stride, esize):
            return base + offset
    raise ValueError(f'no second store base for stride {stride}')


def quiet_window(params, touched, size=0x800, align=0x100):
    """A window for the DMA stream that no op touches, from the middle of the DTCM up."""
    top = params['dtcm_bytes']
    for low in list(range(top // 2, top, align)) + list(range(0, top // 2, align)):
        if low + size <= top and not any(low <= address < low + size for address in touched):
            return low, size
    raise ValueError('no DTCM window is free for the DMA stream')


def op_word(op, register, base_reg, stride_reg, esize):
    e = esize.bit_length() - 1
    if op == 'vld':
        return isa.vld(register, base_reg, 0, e=e)
    if op == 'vst':
        return isa.vst(register, base_reg, 0, e=e)
    if op == 'vlds':
        return isa.vlds(register, base_reg, stride_reg, e)
    return isa.vsts(register, base_reg, stride_reg, e)


def build(params):
    prog = program(params)
    touched = set()
    for first, second, esize, base, stride, other, other_stride in pairs(params):
        touched |= span(params, first, base, stride, esize)
        touched |= span(params, second, other, other_stride, esize)
    stream = quiet_window(params, touched)
    prog.data(0, pattern(params['dtcm_bytes'], 13))
    load_vectors(prog, params, FIRST_BASE, 0x1000, SOURCES, seed=31)

    # Pairs run back to back, and every third is followed by a SYNC m, so that
    # they meet the DMA stream and one another at varying phases.
    destination = 0
    for index, (first, second, esize, base, stride, other, other_stride) in enumerate(
            pairs(params)):
        spans = [span(params, first, base, stride, esize),
                 span(params, second, other, other_stride, esize)]
        stores = [op for op in (first, second) if op.startswith('vst')]
        if len(stores) == 2 and spans[0] & spans[1]:
            raise ValueError(f'the stores of pair {index} overlap')
        if any(op == 'vsts' and self_overlaps(params, at, step, esize)
               for op, at, step in ((first, base, stride), (second, other, other_stride))):
            raise ValueError(f'a store of pair {index} overlaps itself')

        const(prog, FIRST_BASE, base)
        const(prog, FIRST_STRIDE, stride)
        const(prog, SECOND_BASE, other)
        const(prog, SECOND_STRIDE, other_stride)
        words = []
        for op, base_reg, stride_reg in ((first, FIRST_BASE, FIRST_STRIDE),
                                         (second, SECOND_BASE, SECOND_STRIDE)):
            if op.startswith('vst'):
                register = SOURCES[index % len(SOURCES)]
            else:
                register = LOAD_DESTINATIONS[destination % len(LOAD_DESTINATIONS)]
                destination += 1
            words.append(op_word(op, register, base_reg, stride_reg, esize))
        emit(prog, *words)
        if index % 3 == 2:
            emit(prog, isa.sync(m=True))
    emit(prog, isa.sync(m=True))
    finish(prog)
    return Case(prog, traffic=stream, plusargs=['+bg_beat_every=1'])
