from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, vector_fill, words

DATA_BASE = 0x2000
BASE_REG = 30
COUNT_REGS = range(1, 11)
SCALAR_REGS = range(11, 19)
RESULT_VS = range(3, 15)

TYPES = ('i8', 'i16', 'i32', 'c16')
LANE_BITS = {'i8': 8, 'i16': 16, 'i32': 32, 'c16': 16}
PLAIN_FNS = ('add', 'sub', 'min', 'max', 'abs', 'neg', 'avg', 'minu', 'maxu')
SATURATING_FNS = ('add', 'sub', 'abs', 'neg')
COMPLEX_FNS = ('add', 'sub', 'neg', 'conj')
ROUNDINGS = ('trunc', 'hup', 'heven', 'haway')

# Scalar operands, truncated to each lane: sign bit alone, largest positive, all
# ones, lane minimum and maximum after truncation, and a mixed pair for complex.
SCALARS = (0x80000000, 0x7FFFFFFF, 0xFFFFFFFF, 0, 1, 0x00007F80, 0x12348000, 0x8001FF7F)

# Ties and near-ties for shifts by 1 to 3 under every rounding mode
TIES = (1, -1, 2, -2, 3, -3, 5, -5, 6, -6, 4, -4, 12, -12, 7, -7)


def specials(bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return [low, high, 0, -1, 1, low + 1, high - 1, -(1 << (bits - 2))]


def chunks(values, size):
    """values in vectors of size lanes, the last one padded by repeating from the start."""
    out = []
    for start in range(0, len(values), size):
        part = list(values[start:start + size])
        part += values[:size - len(part)]
        out.append(part)
    return out


class Sequence:
    """Rotating destinations and a running data address."""

    def __init__(self):
        self.vector = 0
        self.lane_predicate = 0
        self.data = DATA_BASE

    def vd(self):
        self.vector += 1
        return RESULT_VS[self.vector % len(RESULT_VS)]

    def lpd(self):
        self.lane_predicate += 1
        return self.lane_predicate % 8


def load(prog, params, state, registers, lane_lists, bits):
    """Places one vector per lane list, loads them into registers and waits out the load."""
    vbytes = params['vlen'] // 8
    const(prog, BASE_REG, state.data)
    for lanes in lane_lists:
        prog.data(state.data, words(lanes, bits // 8))
        state.data += vbytes
    for register in registers:
        emit(prog, isa.vld(register, BASE_REG, vbytes // 4, e=2, pi=True))
    vector_fill(prog, 3)


def shift_counts(bits):
    immediate = sorted({count for count in (0, 1, 2, 3, bits - 1, bits, bits + 1, 31) if count < 32})
    register = [0, 1, 3, bits - 1, bits, bits + 1, 32, 0x101, 0x80000001, 0xFFFFFFFF]
    return immediate, register


def shift_ops(prog, state, t, source, count, register=None):
    for kind in ('sll', 'sllsat', 'srl', 'sra'):
        for rnd in (ROUNDINGS if kind in ('srl', 'sra') else ('trunc',)):
            if register is None:
                emit(prog, isa.vshi(state.vd(), source, count, t, kind, rnd))
            else:
                emit(prog, isa.vshr(state.vd(), source, register, t, kind, rnd))


def build(params):
    prog = program(params)
    state = Sequence()
    for index, value in zip(SCALAR_REGS, SCALARS):
        const(prog, index, value)

    for t in TYPES:
        bits = LANE_BITS[t]
        lanes = params['vlen'] // bits
        values = specials(bits)

        # two-operand functions over every pair of boundary values
        firsts = [a for a in values for b in values]
        seconds = [b for a in values for b in values]
        for first, second in zip(chunks(firsts, lanes), chunks(seconds, lanes)):
            load(prog, params, state, (1, 2), (first, second), bits)
            plain = COMPLEX_FNS if t == 'c16' else PLAIN_FNS
            saturating = COMPLEX_FNS if t == 'c16' else SATURATING_FNS
            for fn in plain:
                emit(prog, isa.varith(state.vd(), 1, 2, t, 0, fn))
            for fn in saturating:
                emit(prog, isa.varith(state.vd(), 1, 2, t, 1, fn))
            for cond in isa.COND:
                emit(prog, isa.vcmp(state.lpd(), 1, 2, t, cond))
            for fn in ('and', 'or', 'xor', 'andn', 'not'):
                emit(prog, isa.vlogic(state.vd(), 1, 2, fn))

        # scalar operands
        for vector in chunks(values, lanes):
            load(prog, params, state, (1,), (vector,), bits)
            for scalar in SCALAR_REGS:
                for fn, saturate in (('add', 0), ('sub', 0), ('add', 1), ('sub', 1)):
                    emit(prog, isa.variths(state.vd(), 1, scalar, t, saturate, fn))
                if t != 'c16':
                    for fn in ('min', 'max'):
                        emit(prog, isa.variths(state.vd(), 1, scalar, t, 0, fn))
                for cond in isa.COND:
                    emit(prog, isa.vcmps(state.lpd(), 1, scalar, t, cond))

        # shifts by immediate and by register, every kind and rounding mode
        immediate, register = shift_counts(bits)
        for index, count in zip(COUNT_REGS, register):
            const(prog, index, count)
        for vector in chunks(values + list(TIES), lanes):
            load(prog, params, state, (1,), (vector,), bits)
            for count in immediate:
                shift_ops(prog, state, t, 1, count)
            for index in COUNT_REGS[:len(register)]:
                shift_ops(prog, state, t, 1, 0, register=index)

    vector_fill(prog, 2)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
