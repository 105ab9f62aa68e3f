from dataclasses import dataclass, field

from dv.model import vector_ops as vo

# UNIT CLASSES
SALU, CTL, SLS, VALU, VMAC, VLS = 'salu', 'ctl', 'sls', 'valu', 'vmac', 'vls'
UNIT_OF_CLASS = {0: SALU, 1: SALU, 2: CTL, 3: SLS, 4: VALU, 5: VALU, 6: VMAC, 7: VLS}
VECTOR_UNITS = (VALU, VMAC, VLS)

# FORMATS
# (class, major) -> (mnemonic, [(field, high bit, low bit)])
FORMATS = {
    (0, 0): ('alu', [('rd', 18, 14), ('ra', 13, 9), ('rb', 8, 4), ('fn', 3, 0)]),
    (0, 1): ('cmp', [('pd', 18, 16), ('ra', 13, 9), ('rb', 8, 4), ('cond', 2, 0)]),
    (0, 2): ('plog', [('pd', 18, 16), ('pa', 15, 13), ('pb', 12, 10), ('fn', 2, 0)]),
    (1, 0): ('addi', [('rd', 18, 14), ('ra', 13, 9), ('imm', 8, 0)]),
    (1, 1): ('andi', [('rd', 18, 14), ('ra', 13, 9), ('imm', 8, 0)]),
    (1, 2): ('shi', [('rd', 18, 14), ('ra', 13, 9), ('kind', 8, 7), ('sh', 4, 0)]),
    (1, 3): ('cmpi', [('pd', 18, 16), ('cond', 15, 13), ('ra', 12, 8), ('imm', 7, 0)]),
    (2, 0): ('b', [('off', 18, 0)]),
    (2, 1): ('br', [('kind', 18, 16), ('n', 15, 15), ('ra', 13, 9)]),
    (2, 2): ('loop', [('n', 18, 18), ('rc', 17, 13), ('start', 12, 8), ('len', 7, 0)]),
    (2, 3): ('loopi', [('n', 18, 18), ('count', 17, 11), ('start', 10, 7), ('len', 6, 0)]),
    (2, 4): ('mvc', [('dir', 18, 18), ('r', 17, 13), ('cr', 5, 0)]),
    (2, 5): ('sync', [('m', 16, 16), ('mask', 15, 0)]),
    (2, 6): ('nop', []),
    (3, 0): ('ld', [('rd', 18, 14), ('ra', 13, 9), ('size', 8, 7), ('z', 6, 6), ('pi', 5, 5),
                    ('off', 4, 0)]),
    (3, 1): ('st', [('rs', 18, 14), ('ra', 13, 9), ('size', 8, 7), ('n', 6, 6), ('pi', 5, 5),
                    ('off', 4, 0)]),
    (3, 2): ('vext', [('rd', 18, 14), ('vs', 13, 10), ('size', 9, 8), ('z', 7, 7), ('rb', 4, 0)]),
    (4, 0): ('varith', [('vd', 18, 15), ('va', 14, 11), ('vb', 10, 7), ('t', 6, 5), ('s', 4, 4),
                        ('fn', 3, 0)]),
    (4, 1): ('variths', [('vd', 18, 15), ('va', 14, 11), ('rs', 10, 6), ('n', 5, 5), ('t', 4, 3),
                         ('s', 2, 2), ('fn', 1, 0)]),
    (4, 2): ('vshi', [('vd', 18, 15), ('va', 14, 11), ('sh', 10, 6), ('t', 5, 4), ('kind', 3, 2),
                      ('rnd', 1, 0)]),
    (4, 3): ('vshr', [('vd', 18, 15), ('va', 14, 11), ('rs', 10, 6), ('t', 5, 4), ('kind', 3, 2),
                      ('rnd', 1, 0)]),
    (4, 4): ('vcmp', [('lpd', 18, 16), ('va', 14, 11), ('vb', 10, 7), ('t', 6, 5), ('cond', 2, 0)]),
    (4, 5): ('vcmps', [('lpd', 18, 16), ('va', 14, 11), ('rs', 10, 6), ('n', 5, 5), ('t', 4, 3),
                       ('cond', 2, 0)]),
    (4, 6): ('vlogic', [('vd', 18, 15), ('va', 14, 11), ('vb', 10, 7), ('fn', 2, 0)]),
    (5, 0): ('vsel', [('vd', 18, 15), ('va', 14, 11), ('vb', 10, 7), ('lp', 2, 0)]),
    (5, 1): ('vbcst', [('vd', 18, 15), ('rs', 10, 6), ('n', 5, 5), ('t', 4, 3)]),
    (5, 2): ('vshuf', [('vd', 18, 15), ('va', 14, 11), ('vb', 10, 7), ('t', 6, 5)]),
    (5, 3): ('vwin', [('vd', 18, 15), ('va', 14, 11), ('vb', 10, 7), ('rs', 5, 1), ('n', 0, 0)]),
    (5, 4): ('vlpmov', [('dir', 18, 18), ('v', 17, 14), ('lp', 2, 0)]),
    (5, 5): ('vlplog', [('lpd', 18, 16), ('lpa', 15, 13), ('lpb', 12, 10), ('fn', 2, 0)]),
    (6, 0): ('vmac', [('ac', 18, 16), ('ow', 15, 15), ('va', 14, 11), ('vb', 10, 7)]),
    (6, 1): ('vmacs', [('ac', 18, 16), ('ow', 15, 15), ('va', 14, 11), ('rs', 10, 6), ('n', 5, 5)]),
    (6, 2): ('vmacb', [('ac', 18, 16), ('ow', 15, 15), ('va', 14, 11), ('vb', 10, 7), ('rs', 5, 1),
                       ('n', 0, 0)]),
    (6, 3): ('vdot8', [('ac', 18, 16), ('ow', 15, 15), ('va', 14, 11), ('vb', 10, 7)]),
    (6, 4): ('vcmul', [('ac', 18, 16), ('ow', 15, 15), ('va', 14, 11), ('vb', 10, 7),
                       ('cj', 6, 6)]),
    (6, 5): ('vmova', [('vd', 18, 15), ('ac', 14, 12), ('sh', 11, 7), ('rnd', 6, 5), ('s', 4, 4),
                       ('clr', 3, 3)]),
    (6, 6): ('vaccr', [('dir', 18, 18), ('v', 17, 14), ('ac', 13, 11), ('slice', 10, 9)]),
    (7, 0): ('vld', [('vd', 18, 15), ('ra', 14, 10), ('e', 9, 8), ('pi', 7, 7), ('off', 6, 0)]),
    (7, 1): ('vst', [('vs', 18, 15), ('ra', 14, 10), ('e', 9, 8), ('pi', 7, 7), ('off', 6, 0)]),
    (7, 2): ('vlds', [('vd', 18, 15), ('ra', 14, 10), ('e', 9, 8), ('rs', 4, 0)]),
    (7, 3): ('vsts', [('vs', 18, 15), ('ra', 14, 10), ('e', 9, 8), ('rs', 4, 0)]),
    (7, 4): ('vstm', [('vs', 18, 15), ('ra', 14, 10), ('e', 9, 8), ('pi', 7, 7), ('lp', 6, 4),
                      ('off', 3, 0)]),
}

# MOVK and MVKH own bits 20:0, so the low two major bits belong to rd.
WIDE_FORMATS = {
    0: ('mvkh', [('rd', 20, 16), ('imm', 15, 0)]),
    1: ('movk', [('rd', 20, 16), ('imm', 15, 0)]),
}

SIGNED_FIELDS = {
    'addi': {'imm': 9}, 'andi': {'imm': 9}, 'cmpi': {'imm': 8}, 'movk': {'imm': 16},
    'b': {'off': 19}, 'ld': {'off': 5}, 'st': {'off': 5}, 'vld': {'off': 7}, 'vst': {'off': 7},
    'vstm': {'off': 4},
}

# Sources that may carry .new, as (N field, register field).
NEW_SOURCES = {
    'st': ('n', 'rs'), 'br': ('n', 'ra'), 'variths': ('n', 'rs'), 'vcmps': ('n', 'rs'),
    'vbcst': ('n', 'rs'), 'vwin': ('n', 'rs'), 'vmacs': ('n', 'rs'), 'vmacb': ('n', 'rs'),
}

# CONTROL REGISTERS
CSR, IER, IFR, ISTP, IRP, NRP, EPC, ECAUSE, EADDR = range(9)
LC0, LS0, LE0, LC1, LS1, LE1, PRED, CYCLO, CYCHI, EBT, EBD = range(9, 20)
NUM_CREGS = 20
READ_ONLY_CREGS = {IFR, CYCLO, CYCHI}
LOOP_CREGS = {LC0: 0, LS0: 0, LE0: 0, LC1: 1, LS1: 1, LE1: 1}


@dataclass
class Op:
    word: int
    address: int
    cls: int
    major: int
    unit: str
    name: str = 'undefined'
    f: dict = field(default_factory=dict)
    guarded: bool = False
    guard_new: bool = False
    guard_neg: bool = False
    guard_pred: int = 0
    error: str = ''

    @property
    def is_vector(self):
        return self.unit in VECTOR_UNITS


def _bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def decode(word, address=0):
    """One op word to an Op; op.error names an undefined encoding."""
    cls = _bits(word, 24, 22)
    major = _bits(word, 21, 19)
    op = Op(word=word, address=address, cls=cls, major=major, unit=UNIT_OF_CLASS[cls])
    op.guarded = bool(word >> 29 & 1)
    op.guard_new = bool(word >> 30 & 1)
    op.guard_neg = bool(word >> 28 & 1)
    op.guard_pred = _bits(word, 27, 25)
    if not op.guarded and _bits(word, 30, 25) & 0b101111:
        op.error = 'guard fields set on an unguarded op'
        return op

    if cls in WIDE_FORMATS and major >= 4:
        name, fields = WIDE_FORMATS[cls]
        body = _bits(word, 20, 0)
    elif (cls, major) in FORMATS:
        name, fields = FORMATS[(cls, major)]
        body = _bits(word, 18, 0)
    else:
        op.error = f'undefined major {cls}.{major}'
        return op

    named = 0
    for fname, high, low in fields:
        op.f[fname] = _bits(body, high, low)
        named |= ((1 << (high - low + 1)) - 1) << low
    if body & ~named:
        op.error = f'{name}: unnamed bits set'
        return op
    for fname, width in SIGNED_FIELDS.get(name, {}).items():
        op.f[fname] = _signed(op.f[fname], width)
    op.name = name

    op.error = _field_error(op)
    return op


def _field_error(op):
    """Field values that the instruction set leaves undefined."""
    f = op.f
    name = op.name
    if name == 'alu':
        if f['fn'] == 15:
            return 'ALU function 15'
        if f['fn'] == 14 and f['rb']:
            return 'ABS with rb not 0'
    if name == 'plog' or name == 'vlplog':
        pb = f['pb'] if name == 'plog' else f['lpb']
        if f['fn'] >= 6:
            return 'predicate function 6 or 7'
        if f['fn'] in (4, 5) and pb:
            return 'NOT or MOV with a second operand'
    if name == 'shi' and f['kind'] == 3:
        return 'shift kind 3'
    if name == 'br' and f['kind'] > 3:
        return 'branch kind above 3'
    if name == 'mvc':
        if f['cr'] >= NUM_CREGS:
            return f'control register {f["cr"]} is undefined'
        if f['dir'] == 1 and f['cr'] in READ_ONLY_CREGS:
            return f'control register {f["cr"]} is read-only'
    if name in ('ld', 'st', 'vext') and f['size'] == 3:
        return 'size 3'
    if op.unit == VLS and f['e'] == 3:
        return 'element size 3'
    if name == 'varith':
        fn, etype, saturated = f['fn'], f['t'], f['s']
        if fn > vo.MAXU:
            return f'VARITH function {fn}'
        if etype == vo.CINT16 and fn not in vo.COMPLEX_FNS:
            return 'VARITH function not defined for complex'
        if etype != vo.CINT16 and fn == vo.CONJ:
            return 'CONJ on a real type'
        if saturated and fn not in vo.SATURATING:
            return 'saturation on MIN, MAX, MINU, MAXU or AVG'
    if name == 'variths':
        if f['s'] and f['fn'] in (vo.MIN, vo.MAX):
            return 'saturation on MIN or MAX'
        if f['t'] == vo.CINT16 and f['fn'] in (vo.MIN, vo.MAX):
            return 'MIN or MAX on complex'
    if name in ('vshi', 'vshr') and f['kind'] in (vo.SLL, vo.SLL_SAT) and f['rnd']:
        return 'rounding on a left shift'
    if name == 'vlogic' and f['fn'] > 4:
        return f'VLOGIC function {f["fn"]}'
    if name == 'vaccr' and f['slice'] == 3:
        return 'VACCR slice 3'
    return ''


# DESTINATIONS
def salu_destination(op):
    """('r', idx) or ('p', idx) written by a SALU op."""
    if op.name in ('alu', 'mvkh', 'addi', 'andi', 'shi', 'movk'):
        return ('r', op.f['rd'])
    if op.name in ('cmp', 'plog', 'cmpi'):
        return ('p', op.f['pd'])
    return None
