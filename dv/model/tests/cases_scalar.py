from dv.model import isa
from dv.model.tests.common import EXC_VECTOR, program


def salu_ops():
    p = program()
    for op in [isa.movk(1, -2), isa.mvkh(1, 0x8000), isa.movk(2, 7), isa.sub(3, 2, 1),
               isa.sra(4, 1, 2), isa.mpy(5, 1, 1), isa.mpyu(6, 1, 2),
               isa.cmpi(1, 1, -1, 'lt'), isa.cmpi(2, 1, -1, 'geu'), isa.plog(3, 1, 2, 'andn'),
               isa.abs_(7, 1), isa.andi(8, 1, -16), isa.slli(9, 2, 29), isa.min_(10, 1, 2),
               isa.max_(11, 1, 2), isa.addi(12, 0, 255), isa.add(13, 12, 2, g=('p', 3)),
               isa.add(14, 12, 2, g=('!p', 3))]:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 fffffffe
        1 @ 00000004
        1 R 1 8000fffe
        2 @ 00000008
        2 R 2 00000007
        3 @ 0000000c
        3 R 3 7fff0009
        4 @ 00000010
        4 R 4 ff0001ff
        5 @ 00000014
        5 R 5 00000004
        6 @ 00000018
        6 R 6 0006fff2
        7 @ 0000001c
        7 P 1 1
        8 @ 00000020
        8 P 2 0
        9 @ 00000024
        9 P 3 1
        10 @ 00000028
        10 R 7 7fff0002
        11 @ 0000002c
        11 R 8 8000fff0
        12 @ 00000030
        12 R 9 e0000000
        13 @ 00000034
        13 R 10 8000fffe
        14 @ 00000038
        14 R 11 00000007
        15 @ 0000003c
        15 R 12 000000ff
        16 @ 00000040
        16 R 13 00000106
        17 @ 00000044
        18 @ 00000048
    """
    return dict(name='salu_ops', program=p, stop='end', log=log)


def new_operands():
    p = program(8)
    p.emit(isa.packet([isa.movk(1, 10), isa.movk(2, 20)]))
    p.emit(isa.packet([isa.cmpi(1, 1, 10, 'eq')]))
    p.emit(isa.packet([isa.add(4, 1, 2, g=('p', 1)), isa.sub(4, 1, 2, g=('!p', 1)),
                       isa.st(4, 0, 0, size='w', n=True)]))
    p.emit(isa.packet([isa.add(5, 1, 2, g=('!p', 1)), isa.st(5, 0, 1, size='w', n=True)]))
    p.emit(isa.packet([isa.cmpi(2, 1, 5, 'gt'), isa.addi(6, 1, 1, g=('p.new', 2))]))
    p.emit(isa.packet([isa.st(7, 0, 2, size='w', n=True)]))
    p.at(EXC_VECTOR['large'])
    p.label('handler')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 0000000a
        0 R 2 00000014
        1 @ 00000008
        1 P 1 1
        2 @ 0000000c
        2 R 4 0000001e
        2 M 00000000 1e
        2 M 00000001 00
        2 M 00000002 00
        2 M 00000003 00
        3 @ 00000018
        3 M 00000004 00
        3 M 00000005 00
        3 M 00000006 00
        3 M 00000007 00
        4 @ 00000020
        4 R 6 0000000b
        4 P 2 1
        5 X 1 00000028
        6 @ 00000220
    """
    return dict(name='new_operands', build='large', program=p, stop='handler', log=log)


def misaligned_and_double_fault():
    p = program()
    p.emit(isa.packet([isa.movk(1, 3)]))
    p.emit(isa.packet([isa.ld(2, 1, 0, size='w')]))
    p.at(EXC_VECTOR['small'])
    for cr, rd in (('eaddr', 3), ('ecause', 4), ('epc', 5), ('csr', 6)):
        p.emit(isa.packet([isa.mvc_from(rd, cr)]))
    p.emit(isa.packet([isa.ld(2, 1, 0, size='w')]))
    log = """
        0 @ 00000000
        0 R 1 00000003
        1 X 3 00000004
        2 @ 00000110
        2 R 3 00000003
        3 @ 00000114
        3 R 4 00000003
        4 @ 00000118
        4 R 5 00000004
        5 @ 0000011c
        5 R 6 00000020
        6 X 15 00000120
    """
    return dict(name='misaligned_and_double_fault', program=p, stop=None, log=log,
                reason='double fault')


def scalar_collision():
    p = program()
    p.emit(isa.packet([isa.movk(1, 1), isa.mvc_from(1, 'csr')]))
    p.at(EXC_VECTOR['small'])
    p.label('handler')
    p.emit(isa.packet([isa.mvc_from(2, 'ecause')]))
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 X 2 00000000
        1 @ 00000110
        1 R 2 00000002
    """
    return dict(name='scalar_collision', program=p, stop='handler', log=log)


def predicate_collision():
    p = program(8)
    p.emit(isa.packet([isa.movk(1, 0xff)]))
    p.emit(isa.packet([isa.cmp(3, 0, 0, 'eq'), isa.mvc_to('pred', 1)]))
    p.emit(isa.packet([isa.cmp(3, 0, 0, 'eq', g=('p', 0)), isa.mvc_to('pred', 1)]))
    p.at(EXC_VECTOR['large'])
    p.label('handler')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 000000ff
        1 X 2 00000004
        2 @ 00000220
    """
    return dict(name='predicate_collision', build='large', program=p, stop='handler', log=log)


def predicate_move():
    p = program(8)
    p.emit(isa.packet([isa.movk(1, 0xa5)]))
    p.emit(isa.packet([isa.cmp(3, 0, 0, 'eq', g=('p', 0)), isa.mvc_to('pred', 1)]))
    p.emit(isa.packet([isa.mvc_from(2, 'pred')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 000000a5
        1 @ 00000004
        1 P 0 1
        1 P 1 0
        1 P 2 1
        1 P 3 0
        1 P 4 0
        1 P 5 1
        1 P 6 0
        1 P 7 1
        1 C 15 000000a5
        2 @ 0000000c
        2 R 2 000000a5
        3 @ 00000010
    """
    return dict(name='predicate_move', build='large', program=p, stop='end', log=log)


def scalar_memory():
    p = program()
    p.data(0x100, range(0x80, 0x80 + 4))
    p.data(0x101, [0x01, 0x02, 0x03])
    ops = [isa.movk(1, 0x100), isa.ld(2, 1, 0, size='b'),
           isa.ld(3, 1, 2, size='b', z=True, pi=True), isa.ld(4, 1, 0, size='h'),
           isa.st(2, 1, 1, size='h'), isa.ld(5, 1, 1, size='h'), isa.mvkh(6, 0x10),
           isa.st(4, 6, 0, size='w'), isa.ld(7, 6, 0, size='w')]
    for op in ops:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 00000100
        1 @ 00000004
        1 R 2 ffffff80
        2 @ 00000008
        2 R 1 00000102
        2 R 3 00000080
        3 @ 0000000c
        3 R 4 00000302
        4 @ 00000010
        4 M 00000104 80
        4 M 00000105 ff
        5 @ 00000014
        5 R 5 ffffff80
        6 @ 00000018
        6 R 6 00100000
        7 @ 0000001c
        8 @ 00000020
        8 R 7 00000302
        9 @ 00000024
    """
    return dict(name='scalar_memory', program=p, stop='end', log=log,
                dtcm={0x100: [0x80, 0x01, 0x02, 0x03, 0x80, 0xff]})


def illegal_packets():
    """Every illegal form stops at the exception vector, checked by its X line."""
    cases = []
    forms = {
        'class_overflow': [isa.ld(1, 0, 0), isa.st(1, 0, 1)],
        'long_chain': [isa.nop(), isa.nop(), isa.nop(), isa.nop(), isa.nop()],
        'write_ifr': [isa.mvc_to('ifr', 1)],
        'undefined_cr': [isa.mvc(0, 1, 20)],
        'alu_fn_15': [isa.alu(1, 2, 3, 15)],
        'unnamed_bit': [isa.raw(isa.nop() | 1)],
        'guard_fields_unguarded': [isa.raw(isa.nop() | (1 << 25))],
        'varith_conj_real': [isa.varith(1, 2, 3, 'i16', False, 'conj')],
        'vaccr_slice_3': [isa.vaccr(0, 1, 0, 3)],
        'two_valu': [isa.vbcst(1, 0, 'i8'), isa.vlogic(2, 1, 1, 'and')],
        'new_without_producer': [isa.vbcst(1, 3, 'i8', n=True)],
    }
    for name, ops in forms.items():
        p = program()
        p.emit(isa.packet(ops))
        p.at(EXC_VECTOR['small'])
        p.label('handler')
        p.emit(isa.packet([isa.nop()]))
        cases.append(dict(name=f'illegal_{name}', program=p, stop='handler',
                          log='0 X 1 00000000\n1 @ 00000110'))
    return cases


CASES = [salu_ops, new_operands, misaligned_and_double_fault, scalar_collision,
         predicate_collision, predicate_move, scalar_memory]
GROUPS = [illegal_packets]
