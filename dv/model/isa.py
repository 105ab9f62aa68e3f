"""Op encoders and program images for Stackyard-DSP.

Every op function returns one 32-bit op word, with operands in the order of
its mnemonic in the instruction set and flags as keywords. Enumerated fields
take the number or its name (``t='i16'``, ``cond='lt'``, ``fn='add'``).
Every op function accepts ``g`` for the guard::

    g=('p', 3)        executes when p3 is 1
    g=('!p', 3)       executes when p3 is 0
    g=('p.new', 3)    reads the value that a SALU op of the packet writes
    g=('!p.new', 3)

Branch and loop targets may be given as label names. Such an op is kept as a
``Ref`` and resolved when the image is built, because its field depends on
the address of its own packet.

``packet([...])`` sets the parallel bits of a list of ops. ``Program`` places
packets and data::

    prog = Program(4)
    prog.at(0x100)
    prog.label('top')
    prog.emit(packet([add(1, 2, 3), ld(4, 5, 0, size=2)]))
    prog.emit(packet([b('top')]))
    prog.data(0x40, bytes(16))
    itcm, dtcm = prog.image(), prog.dtcm_image()

``BUILDS`` holds the parameters of the small, mid and large builds.
"""

BUILDS = {
    'small': dict(issue_w=4, vlen=128, n_salu=1, itcm_bytes=32768, dtcm_bytes=65536),
    'mid': dict(issue_w=8, vlen=512, n_salu=2, itcm_bytes=65536, dtcm_bytes=131072),
    'large': dict(issue_w=8, vlen=1024, n_salu=2, itcm_bytes=65536, dtcm_bytes=262144),
}

# FIELD NAMES
CLS_SALU_R, CLS_SALU_I, CLS_CTL, CLS_SLS, CLS_VALU, CLS_VPERM, CLS_VMAC, CLS_VLS = range(8)

ALU_FN = {'add': 0, 'sub': 1, 'and': 2, 'or': 3, 'xor': 4, 'sll': 5, 'srl': 6, 'sra': 7,
          'min': 8, 'max': 9, 'minu': 10, 'maxu': 11, 'mpy': 12, 'mpyu': 13, 'abs': 14}
COND = {'eq': 0, 'ne': 1, 'lt': 2, 'le': 3, 'gt': 4, 'ge': 5, 'ltu': 6, 'geu': 7}
PLOG_FN = {'and': 0, 'or': 1, 'xor': 2, 'andn': 3, 'not': 4, 'mov': 5}
SHIFT_KIND = {'sll': 0, 'srl': 1, 'sra': 2}
SIZE = {'b': 0, 'h': 1, 'w': 2, 1: 0, 2: 1, 4: 2}
ETYPE = {'i8': 0, 'i16': 1, 'i32': 2, 'c16': 3}
VARITH_FN = {'add': 0, 'sub': 1, 'min': 2, 'max': 3, 'abs': 4, 'neg': 5, 'avg': 6,
             'conj': 7, 'minu': 8, 'maxu': 9}
VSHIFT_KIND = {'sll': 0, 'sllsat': 1, 'srl': 2, 'sra': 3}
RND = {'trunc': 0, 'hup': 1, 'heven': 2, 'haway': 3}
VLOGIC_FN = {'and': 0, 'or': 1, 'xor': 2, 'andn': 3, 'not': 4}
BR_KIND = {'br': 0, 'reti': 1, 'retn': 2, 'rete': 3}
CREG = {'csr': 0, 'ier': 1, 'ifr': 2, 'istp': 3, 'irp': 4, 'nrp': 5, 'epc': 6,
        'ecause': 7, 'eaddr': 8, 'lc0': 9, 'ls0': 10, 'le0': 11, 'lc1': 12, 'ls1': 13,
        'le1': 14, 'pred': 15, 'cyclo': 16, 'cychi': 17, 'ebt': 18, 'ebd': 19}

PAR_BIT = 1 << 31


# FIELD PACKING
def _name(table, value):
    if isinstance(value, str):
        return table[value.lower()]
    return value


def _u(value, width, what):
    value = int(value)
    if not 0 <= value < (1 << width):
        raise ValueError(f'{what}={value} does not fit {width} unsigned bits')
    return value


def _s(value, width, what):
    value = int(value)
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise ValueError(f'{what}={value} does not fit {width} signed bits')
    return value & ((1 << width) - 1)


def _guard(g):
    if g is None:
        return 0
    kind, pred = g
    kind = kind.lower()
    if kind not in ('p', '!p', 'p.new', '!p.new'):
        raise ValueError(f'guard kind {kind!r}')
    word = (1 << 29) | (_u(pred, 3, 'guard') << 25)
    if kind.startswith('!'):
        word |= 1 << 28
    if kind.endswith('.new'):
        word |= 1 << 30
    return word


def encode(cls, major, body, g=None):
    """Any op word from its class, major opcode and 19-bit body."""
    return (_guard(g) | (_u(cls, 3, 'cls') << 22) | (_u(major, 3, 'major') << 19)
            | _u(body, 19, 'body'))


def raw(word):
    """An op word given verbatim, for undefined encodings."""
    return _u(word, 32, 'word')


class Ref:
    """An op whose fields need label addresses, resolved at image time."""

    def __init__(self, build, what):
        self.build = build  # build(packet_address, labels) -> op word
        self.what = what
        self.par = False

    def resolve(self, packet_address, labels):
        word = self.build(packet_address, labels)
        return word | PAR_BIT if self.par else word

    def __repr__(self):
        return f'Ref({self.what})'


def _address(target, labels):
    if isinstance(target, str):
        if target not in labels:
            raise KeyError(f'label {target!r} is not defined')
        return labels[target]
    return target


# SALU OPS
def alu(rd, ra, rb, fn, g=None):
    body = (_u(rd, 5, 'rd') << 14) | (_u(ra, 5, 'ra') << 9) | (_u(rb, 5, 'rb') << 4) \
        | _u(_name(ALU_FN, fn), 4, 'fn')
    return encode(CLS_SALU_R, 0, body, g)


def add(rd, ra, rb, g=None): return alu(rd, ra, rb, 'add', g)
def sub(rd, ra, rb, g=None): return alu(rd, ra, rb, 'sub', g)
def and_(rd, ra, rb, g=None): return alu(rd, ra, rb, 'and', g)
def or_(rd, ra, rb, g=None): return alu(rd, ra, rb, 'or', g)
def xor(rd, ra, rb, g=None): return alu(rd, ra, rb, 'xor', g)
def sll(rd, ra, rb, g=None): return alu(rd, ra, rb, 'sll', g)
def srl(rd, ra, rb, g=None): return alu(rd, ra, rb, 'srl', g)
def sra(rd, ra, rb, g=None): return alu(rd, ra, rb, 'sra', g)
def min_(rd, ra, rb, g=None): return alu(rd, ra, rb, 'min', g)
def max_(rd, ra, rb, g=None): return alu(rd, ra, rb, 'max', g)
def minu(rd, ra, rb, g=None): return alu(rd, ra, rb, 'minu', g)
def maxu(rd, ra, rb, g=None): return alu(rd, ra, rb, 'maxu', g)
def mpy(rd, ra, rb, g=None): return alu(rd, ra, rb, 'mpy', g)
def mpyu(rd, ra, rb, g=None): return alu(rd, ra, rb, 'mpyu', g)
def abs_(rd, ra, g=None): return alu(rd, ra, 0, 'abs', g)


def cmp(pd, ra, rb, cond, g=None):
    body = (_u(pd, 3, 'pd') << 16) | (_u(ra, 5, 'ra') << 9) | (_u(rb, 5, 'rb') << 4) \
        | _u(_name(COND, cond), 3, 'cond')
    return encode(CLS_SALU_R, 1, body, g)


def plog(pd, pa, pb, fn, g=None):
    body = (_u(pd, 3, 'pd') << 16) | (_u(pa, 3, 'pa') << 13) | (_u(pb, 3, 'pb') << 10) \
        | _u(_name(PLOG_FN, fn), 3, 'fn')
    return encode(CLS_SALU_R, 2, body, g)


def mvkh(rd, imm, g=None):
    body = (_u(rd, 5, 'rd') << 16) | _u(imm, 16, 'imm')
    return encode(CLS_SALU_R, 4 | (body >> 19), body & 0x7FFFF, g)


def addi(rd, ra, imm, g=None):
    body = (_u(rd, 5, 'rd') << 14) | (_u(ra, 5, 'ra') << 9) | _s(imm, 9, 'imm')
    return encode(CLS_SALU_I, 0, body, g)


def andi(rd, ra, imm, g=None):
    body = (_u(rd, 5, 'rd') << 14) | (_u(ra, 5, 'ra') << 9) | _s(imm, 9, 'imm')
    return encode(CLS_SALU_I, 1, body, g)


def shi(rd, ra, kind, sh, g=None):
    body = (_u(rd, 5, 'rd') << 14) | (_u(ra, 5, 'ra') << 9) \
        | (_u(_name(SHIFT_KIND, kind), 2, 'kind') << 7) | _u(sh, 5, 'sh')
    return encode(CLS_SALU_I, 2, body, g)


def slli(rd, ra, sh, g=None): return shi(rd, ra, 'sll', sh, g)
def srli(rd, ra, sh, g=None): return shi(rd, ra, 'srl', sh, g)
def srai(rd, ra, sh, g=None): return shi(rd, ra, 'sra', sh, g)


def cmpi(pd, ra, imm, cond, g=None):
    body = (_u(pd, 3, 'pd') << 16) | (_u(_name(COND, cond), 3, 'cond') << 13) \
        | (_u(ra, 5, 'ra') << 8) | _s(imm, 8, 'imm')
    return encode(CLS_SALU_I, 3, body, g)


def movk(rd, imm, g=None):
    """rd = simm16; an unsigned 16-bit value is accepted and taken as its bits."""
    imm = int(imm)
    if 0x8000 <= imm <= 0xFFFF:
        imm -= 0x10000
    body = (_u(rd, 5, 'rd') << 16) | _s(imm, 16, 'imm')
    return encode(CLS_SALU_I, 4 | (body >> 19), body & 0x7FFFF, g)


def const32(rd, value, g=None):
    """Two ops, for two packets: MOVK then MVKH, loading any 32-bit value."""
    value = int(value) & 0xFFFFFFFF
    return [movk(rd, value & 0xFFFF, g), mvkh(rd, value >> 16, g)]


# CTL OPS
def b(target, g=None):
    """Branch; an int is the word offset from the packet, a str a label."""
    def build(packet_address, labels):
        offset = (_address(target, labels) - packet_address) // 4
        return encode(CLS_CTL, 0, _s(offset, 19, 'off'), g)
    if isinstance(target, str):
        return Ref(build, f'b {target}')
    return encode(CLS_CTL, 0, _s(target, 19, 'off'), g)


def _breg(kind, ra, new, g):
    body = (_u(_name(BR_KIND, kind), 3, 'kind') << 16) | (int(bool(new)) << 15) \
        | (_u(ra, 5, 'ra') << 9)
    return encode(CLS_CTL, 1, body, g)


def br(ra, n=False, g=None): return _breg('br', ra, n, g)
def reti(g=None): return _breg('reti', 0, False, g)
def retn(g=None): return _breg('retn', 0, False, g)
def rete(g=None): return _breg('rete', 0, False, g)


def _loop_fields(start, end, packet_address, labels, start_width, len_width):
    if isinstance(start, str):
        start_address = _address(start, labels)
        start_field = (start_address - packet_address) // 4
    else:
        start_field = start
        start_address = packet_address + 4 * start
    if isinstance(end, str):
        len_field = (_address(end, labels) - start_address) // 4
    else:
        len_field = end
    return _u(start_field, start_width, 'start'), _u(len_field, len_width, 'len')


def loop(n, start, length, rc, g=None):
    """LOOP; start is a word offset or a label, length a word count or the end packet label."""
    def build(packet_address, labels):
        start_field, len_field = _loop_fields(start, length, packet_address, labels, 5, 8)
        body = (_u(n, 1, 'n') << 18) | (_u(rc, 5, 'rc') << 13) | (start_field << 8) | len_field
        return encode(CLS_CTL, 2, body, g)
    if isinstance(start, str) or isinstance(length, str):
        return Ref(build, f'loop{n}')
    return build(0, {})


def loopi(n, start, length, count, g=None):
    def build(packet_address, labels):
        start_field, len_field = _loop_fields(start, length, packet_address, labels, 4, 7)
        body = (_u(n, 1, 'n') << 18) | (_u(count, 7, 'count') << 11) | (start_field << 7) \
            | len_field
        return encode(CLS_CTL, 3, body, g)
    if isinstance(start, str) or isinstance(length, str):
        return Ref(build, f'loopi{n}')
    return build(0, {})


def mvc(direction, r, cr, g=None):
    body = (_u(direction, 1, 'dir') << 18) | (_u(r, 5, 'r') << 13) \
        | _u(_name(CREG, cr), 6, 'cr')
    return encode(CLS_CTL, 4, body, g)


def mvc_from(rd, cr, g=None): return mvc(0, rd, cr, g)
def mvc_to(cr, rs, g=None): return mvc(1, rs, cr, g)


def sync(mask=0, m=False, g=None):
    body = (int(bool(m)) << 16) | _u(mask, 16, 'mask')
    return encode(CLS_CTL, 5, body, g)


def nop(g=None):
    return encode(CLS_CTL, 6, 0, g)


# SLS OPS
def ld(rd, ra, off=0, size=2, z=False, pi=False, g=None):
    body = (_u(rd, 5, 'rd') << 14) | (_u(ra, 5, 'ra') << 9) \
        | (_u(_name(SIZE, size), 2, 'size') << 7) | (int(bool(z)) << 6) \
        | (int(bool(pi)) << 5) | _s(off, 5, 'off')
    return encode(CLS_SLS, 0, body, g)


def st(rs, ra, off=0, size=2, pi=False, n=False, g=None):
    body = (_u(rs, 5, 'rs') << 14) | (_u(ra, 5, 'ra') << 9) \
        | (_u(_name(SIZE, size), 2, 'size') << 7) | (int(bool(n)) << 6) \
        | (int(bool(pi)) << 5) | _s(off, 5, 'off')
    return encode(CLS_SLS, 1, body, g)


def vext(rd, vs, rb, size, z=False, g=None):
    body = (_u(rd, 5, 'rd') << 14) | (_u(vs, 4, 'vs') << 10) \
        | (_u(_name(SIZE, size), 2, 'size') << 8) | (int(bool(z)) << 7) | _u(rb, 5, 'rb')
    return encode(CLS_SLS, 2, body, g)


# VALU OPS
def varith(vd, va, vb, t, s, fn, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(vb, 4, 'vb') << 7) \
        | (_u(_name(ETYPE, t), 2, 't') << 5) | (int(bool(s)) << 4) \
        | _u(_name(VARITH_FN, fn), 4, 'fn')
    return encode(CLS_VALU, 0, body, g)


def variths(vd, va, rs, t, s, fn, n=False, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(rs, 5, 'rs') << 6) \
        | (int(bool(n)) << 5) | (_u(_name(ETYPE, t), 2, 't') << 3) | (int(bool(s)) << 2) \
        | _u(_name(VARITH_FN, fn), 2, 'fn')
    return encode(CLS_VALU, 1, body, g)


def vshi(vd, va, sh, t, kind, rnd=0, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(sh, 5, 'sh') << 6) \
        | (_u(_name(ETYPE, t), 2, 't') << 4) | (_u(_name(VSHIFT_KIND, kind), 2, 'kind') << 2) \
        | _u(_name(RND, rnd), 2, 'rnd')
    return encode(CLS_VALU, 2, body, g)


def vshr(vd, va, rs, t, kind, rnd=0, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(rs, 5, 'rs') << 6) \
        | (_u(_name(ETYPE, t), 2, 't') << 4) | (_u(_name(VSHIFT_KIND, kind), 2, 'kind') << 2) \
        | _u(_name(RND, rnd), 2, 'rnd')
    return encode(CLS_VALU, 3, body, g)


def vcmp(lpd, va, vb, t, cond, g=None):
    body = (_u(lpd, 3, 'lpd') << 16) | (_u(va, 4, 'va') << 11) | (_u(vb, 4, 'vb') << 7) \
        | (_u(_name(ETYPE, t), 2, 't') << 5) | _u(_name(COND, cond), 3, 'cond')
    return encode(CLS_VALU, 4, body, g)


def vcmps(lpd, va, rs, t, cond, n=False, g=None):
    body = (_u(lpd, 3, 'lpd') << 16) | (_u(va, 4, 'va') << 11) | (_u(rs, 5, 'rs') << 6) \
        | (int(bool(n)) << 5) | (_u(_name(ETYPE, t), 2, 't') << 3) \
        | _u(_name(COND, cond), 3, 'cond')
    return encode(CLS_VALU, 5, body, g)


def vlogic(vd, va, vb, fn, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(vb, 4, 'vb') << 7) \
        | _u(_name(VLOGIC_FN, fn), 3, 'fn')
    return encode(CLS_VALU, 6, body, g)


# PERMUTE OPS
def vsel(vd, va, vb, lp, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(vb, 4, 'vb') << 7) \
        | _u(lp, 3, 'lp')
    return encode(CLS_VPERM, 0, body, g)


def vbcst(vd, rs, t, n=False, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(rs, 5, 'rs') << 6) | (int(bool(n)) << 5) \
        | (_u(_name(ETYPE, t), 2, 't') << 3)
    return encode(CLS_VPERM, 1, body, g)


def vshuf(vd, va, vb, t, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(vb, 4, 'vb') << 7) \
        | (_u(_name(ETYPE, t), 2, 't') << 5)
    return encode(CLS_VPERM, 2, body, g)


def vwin(vd, va, vb, rs, n=False, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(va, 4, 'va') << 11) | (_u(vb, 4, 'vb') << 7) \
        | (_u(rs, 5, 'rs') << 1) | int(bool(n))
    return encode(CLS_VPERM, 3, body, g)


def vlpmov(direction, v, lp, g=None):
    body = (_u(direction, 1, 'dir') << 18) | (_u(v, 4, 'v') << 14) | _u(lp, 3, 'lp')
    return encode(CLS_VPERM, 4, body, g)


def vlplog(lpd, lpa, lpb, fn, g=None):
    body = (_u(lpd, 3, 'lpd') << 16) | (_u(lpa, 3, 'lpa') << 13) | (_u(lpb, 3, 'lpb') << 10) \
        | _u(_name(PLOG_FN, fn), 3, 'fn')
    return encode(CLS_VPERM, 5, body, g)


# VMAC OPS
def vmac(ac, va, vb, ow=False, g=None):
    body = (_u(ac, 3, 'ac') << 16) | (int(bool(ow)) << 15) | (_u(va, 4, 'va') << 11) \
        | (_u(vb, 4, 'vb') << 7)
    return encode(CLS_VMAC, 0, body, g)


def vmacs(ac, va, rs, ow=False, n=False, g=None):
    body = (_u(ac, 3, 'ac') << 16) | (int(bool(ow)) << 15) | (_u(va, 4, 'va') << 11) \
        | (_u(rs, 5, 'rs') << 6) | (int(bool(n)) << 5)
    return encode(CLS_VMAC, 1, body, g)


def vmacb(ac, va, vb, rs, ow=False, n=False, g=None):
    body = (_u(ac, 3, 'ac') << 16) | (int(bool(ow)) << 15) | (_u(va, 4, 'va') << 11) \
        | (_u(vb, 4, 'vb') << 7) | (_u(rs, 5, 'rs') << 1) | int(bool(n))
    return encode(CLS_VMAC, 2, body, g)


def vdot8(ac, va, vb, ow=False, g=None):
    body = (_u(ac, 3, 'ac') << 16) | (int(bool(ow)) << 15) | (_u(va, 4, 'va') << 11) \
        | (_u(vb, 4, 'vb') << 7)
    return encode(CLS_VMAC, 3, body, g)


def vcmul(ac, va, vb, ow=False, cj=False, g=None):
    body = (_u(ac, 3, 'ac') << 16) | (int(bool(ow)) << 15) | (_u(va, 4, 'va') << 11) \
        | (_u(vb, 4, 'vb') << 7) | (int(bool(cj)) << 6)
    return encode(CLS_VMAC, 4, body, g)


def vmova(vd, ac, sh=0, rnd=0, s=False, clr=False, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(ac, 3, 'ac') << 12) | (_u(sh, 5, 'sh') << 7) \
        | (_u(_name(RND, rnd), 2, 'rnd') << 5) | (int(bool(s)) << 4) | (int(bool(clr)) << 3)
    return encode(CLS_VMAC, 5, body, g)


def vaccr(direction, v, ac, slice_, g=None):
    body = (_u(direction, 1, 'dir') << 18) | (_u(v, 4, 'v') << 14) | (_u(ac, 3, 'ac') << 11) \
        | (_u(slice_, 2, 'slice') << 9)
    return encode(CLS_VMAC, 6, body, g)


# VLS OPS
def vld(vd, ra, off=0, e=0, pi=False, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(ra, 5, 'ra') << 10) | (_u(_name(SIZE, e), 2, 'e') << 8) \
        | (int(bool(pi)) << 7) | _s(off, 7, 'off')
    return encode(CLS_VLS, 0, body, g)


def vst(vs, ra, off=0, e=0, pi=False, g=None):
    body = (_u(vs, 4, 'vs') << 15) | (_u(ra, 5, 'ra') << 10) | (_u(_name(SIZE, e), 2, 'e') << 8) \
        | (int(bool(pi)) << 7) | _s(off, 7, 'off')
    return encode(CLS_VLS, 1, body, g)


def vlds(vd, ra, rs, e, g=None):
    body = (_u(vd, 4, 'vd') << 15) | (_u(ra, 5, 'ra') << 10) | (_u(_name(SIZE, e), 2, 'e') << 8) \
        | _u(rs, 5, 'rs')
    return encode(CLS_VLS, 2, body, g)


def vsts(vs, ra, rs, e, g=None):
    body = (_u(vs, 4, 'vs') << 15) | (_u(ra, 5, 'ra') << 10) | (_u(_name(SIZE, e), 2, 'e') << 8) \
        | _u(rs, 5, 'rs')
    return encode(CLS_VLS, 3, body, g)


def vstm(vs, ra, lp, off=0, e=0, pi=False, g=None):
    body = (_u(vs, 4, 'vs') << 15) | (_u(ra, 5, 'ra') << 10) | (_u(_name(SIZE, e), 2, 'e') << 8) \
        | (int(bool(pi)) << 7) | (_u(lp, 3, 'lp') << 4) | _s(off, 4, 'off')
    return encode(CLS_VLS, 4, body, g)


# PACKETS AND IMAGES
def packet(ops):
    """Sets the parallel bit on every op but the last."""
    if isinstance(ops, (int, Ref)):
        ops = [ops]
    ops = list(ops)
    if not ops:
        raise ValueError('a packet holds at least one op')
    words = []
    for index, op in enumerate(ops):
        chained = index < len(ops) - 1
        if isinstance(op, Ref):
            op.par = chained
            words.append(op)
        else:
            op &= ~PAR_BIT
            words.append(op | PAR_BIT if chained else op)
    return words


class Program:
    """Packets placed in the ITCM and data placed in the DTCM."""

    def __init__(self, issue_w=4, itcm_bytes=None, dtcm_bytes=None):
        self.issue_w = issue_w
        self.itcm_bytes = itcm_bytes
        self.dtcm_bytes = dtcm_bytes
        self.addr = 0
        self.labels = {}
        self.ops = {}         # byte address -> int or Ref
        self.packet_of = {}   # op address -> address of its packet's first op
        self.packets = []     # first-op addresses in emit order
        self.dtcm = {}        # byte address -> byte

    def at(self, addr):
        if addr % 4:
            raise ValueError(f'packet address {addr:#x} is not 4-byte aligned')
        self.addr = addr
        return self

    def label(self, name, addr=None):
        if name in self.labels:
            raise ValueError(f'label {name!r} defined twice')
        self.labels[name] = self.addr if addr is None else addr
        return self

    def emit(self, words, at=None):
        if at is not None:
            self.at(at)
        if isinstance(words, (int, Ref)):
            words = packet([words])
        start = self.addr
        for word in words:
            if self.addr in self.ops:
                raise ValueError(f'ITCM word {self.addr:#x} written twice')
            self.ops[self.addr] = word
            self.packet_of[self.addr] = start
            self.addr += 4
        self.packets.append(start)
        return start

    def line(self):
        """Moves to the next fetch-line boundary."""
        line_bytes = 4 * self.issue_w
        self.addr = (self.addr + line_bytes - 1) // line_bytes * line_bytes
        return self

    def words(self):
        """Resolved op words as {address: word}."""
        return {addr: (op.resolve(self.packet_of[addr], self.labels) if isinstance(op, Ref)
                       else op)
                for addr, op in self.ops.items()}

    def image(self, size=None):
        size = size or self.itcm_bytes or (max(self.ops, default=0) + 4)
        image = bytearray(size)
        for addr, word in self.words().items():
            if addr + 4 > size:
                raise ValueError(f'op at {addr:#x} is outside the {size}-byte ITCM')
            image[addr:addr + 4] = word.to_bytes(4, 'little')
        return bytes(image)

    def data(self, addr, values, width=1):
        """Places bytes, or a list of integers of width bytes, from addr."""
        if isinstance(values, (bytes, bytearray)):
            raw_bytes = bytes(values)
        else:
            raw_bytes = b''.join((int(v) & ((1 << (8 * width)) - 1)).to_bytes(width, 'little')
                                 for v in values)
        for offset, value in enumerate(raw_bytes):
            self.dtcm[addr + offset] = value
        return self

    def dtcm_image(self, size=None):
        size = size or self.dtcm_bytes or (max(self.dtcm, default=-1) + 1)
        image = bytearray(size)
        for addr, value in self.dtcm.items():
            image[addr % size] = value
        return bytes(image)


def hex_lines(image, word_bytes=4):
    """One little-endian word per line, for $readmemh."""
    if len(image) % word_bytes:
        image = image + bytes(word_bytes - len(image) % word_bytes)
    return [image[i:i + word_bytes][::-1].hex() for i in range(0, len(image), word_bytes)]


def write_hex(path, image, word_bytes=4):
    with open(path, 'w') as out:
        out.write('\n'.join(hex_lines(image, word_bytes)) + '\n')


def read_hex(path, word_bytes=4):
    data = bytearray()
    with open(path) as lines:
        for line in lines:
            line = line.split('//')[0].strip()
            if not line or line.startswith('@'):
                continue
            data += int(line, 16).to_bytes(word_bytes, 'little')
    return bytes(data)
