from dv.model import isa
from dv.model.tests.common import EXC_VECTOR, program

V1 = '80007ffffffa0005fffc0003fffe0001'  # int16 lanes 1 -2 3 -4 5 -6 32767 -32768


def valu_and_mac():
    p = program()
    p.data(0x200, [1, -2, 3, -4, 5, -6, 32767, -32768], width=2)
    ops = [
        isa.movk(1, 0x200),
        isa.vld(1, 1),
        isa.movk(2, 0x100),
        isa.vbcst(2, 2, 'i16'),
        isa.vbcst(3, 2, 'i8'),
        isa.movk(3, -1),
        isa.vbcst(4, 3, 'i32'),
        isa.varith(5, 1, 2, 'i16', True, 'add'),
        isa.vshi(6, 1, 1, 'i16', 'sra', 'hup'),
        isa.vcmps(1, 1, 0, 'i16', 'lt'),
        isa.vlogic(7, 1, 4, 'xor'),
        isa.vsel(8, 1, 2, 1),
        isa.vmac(0, 1, 2, ow=True),
        isa.vmac(0, 1, 2),
        isa.vmova(9, 0, sh=9, rnd='hup', s=True, clr=True),
        isa.vst(5, 1, 4, e=2),
        isa.sync(1 << 9, m=True),
        isa.vext(4, 9, 3, 'h'),
        isa.ld(6, 1, 4, size='w'),
    ]
    for op in ops:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    acc1 = ('ffffff800000' '0000007fff00' 'fffffffffa00' '000000000500'
            'fffffffffc00' '000000000300' 'fffffffffe00' '000000000100')
    acc2 = ('ffffff000000' '000000fffe00' 'fffffffff400' '000000000a00'
            'fffffffff800' '000000000600' 'fffffffffc00' '000000000200')
    v5_bytes = [0x01, 0x01, 0xfe, 0x00, 0x03, 0x01, 0xfc, 0x00,
                0x05, 0x01, 0xfa, 0x00, 0xff, 0x7f, 0x00, 0x81]
    stores = '\n'.join(f'15 M {0x210 + k:08x} {byte:02x}' for k, byte in enumerate(v5_bytes))
    log = f"""
        0 @ 00000000
        0 R 1 00000200
        1 @ 00000004
        1 V 1 {V1}
        2 @ 00000008
        2 R 2 00000100
        3 @ 0000000c
        3 V 2 01000100010001000100010001000100
        4 @ 00000010
        4 V 3 00000000000000000000000000000000
        5 @ 00000014
        5 R 3 ffffffff
        6 @ 00000018
        6 V 4 ffffffffffffffffffffffffffffffff
        7 @ 0000001c
        7 V 5 81007fff00fa010500fc010300fe0101
        8 @ 00000020
        8 V 6 c0004000fffd0003fffe0002ffff0001
        9 @ 00000024
        9 L 1 cccc
        10 @ 00000028
        10 V 7 7fff80000005fffa0003fffc0001fffe
        11 @ 0000002c
        11 V 8 80000100fffa0100fffc0100fffe0100
        12 @ 00000030
        12 A 0 {acc1}
        13 @ 00000034
        13 A 0 {acc2}
        14 @ 00000038
        14 V 9 {V1}
        14 A 0 {'0' * 96}
        15 @ 0000003c
        {stores}
        16 @ 00000040
        17 @ 00000044
        17 R 4 ffff8000
        18 @ 00000048
        18 R 6 00fe0101
        19 @ 0000004c
    """
    return dict(name='valu_and_mac', program=p, stop='end', log=log,
                dtcm={0x210: v5_bytes})


def vector_memory():
    p = program()
    p.data(0xfff8, range(0xa0, 0xa8))
    p.data(0x0000, range(0xb0, 0xb8))
    p.data(0x100, range(32))
    ops = [
        isa.movk(1, -8),
        isa.vld(1, 1),
        isa.movk(2, 3),
        isa.movk(3, 0x100),
        isa.vlds(2, 3, 2, 'h'),
        isa.movk(4, 0x5555),
        isa.vbcst(3, 4, 'i16'),
        isa.vbcst(4, 4, 'i8'),
        isa.vlpmov(1, 3, 2),
        isa.movk(5, 0x300),
        isa.vsts(2, 5, 2, 'h'),
        isa.vstm(1, 1, 2, off=1, e=2, pi=True),
        isa.vwin(5, 1, 2, 2),
        isa.vshuf(6, 1, 3, 'i8'),
    ]
    for op in ops:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    strided = [(0x300 + 3 * i + j, (3 * i + j)) for i in range(8) for j in range(2)]
    strided_log = '\n'.join(f'10 M {a:08x} {b:02x}' for a, b in strided)
    masked = [(0x0, 0xb0), (0x2, 0xb2), (0x4, 0xb4), (0x6, 0xb6),
              (0xfff8, 0xa0), (0xfffa, 0xa2), (0xfffc, 0xa4), (0xfffe, 0xa6)]
    masked_log = '\n'.join(f'11 M {a:08x} {b:02x}' for a, b in masked)
    log = f"""
        0 @ 00000000
        0 R 1 fffffff8
        1 @ 00000004
        1 V 1 b7b6b5b4b3b2b1b0a7a6a5a4a3a2a1a0
        2 @ 00000008
        2 R 2 00000003
        3 @ 0000000c
        3 R 3 00000100
        4 @ 00000010
        4 V 2 16151312100f0d0c0a09070604030100
        5 @ 00000014
        5 R 4 00005555
        6 @ 00000018
        6 V 3 55555555555555555555555555555555
        7 @ 0000001c
        7 V 4 55555555555555555555555555555555
        8 @ 00000020
        8 L 2 5555
        9 @ 00000024
        9 R 5 00000300
        10 @ 00000028
        {strided_log}
        11 @ 0000002c
        11 R 1 fffffffc
        {masked_log}
        12 @ 00000030
        12 V 5 030100b7b6b5b4b3b2b1b0a7a6a5a4a3
        13 @ 00000034
        13 V 6 a5a5a5a5a5a5a5a5a5a5a5a5a5a5a5a5
        14 @ 00000038
    """
    return dict(name='vector_memory', program=p, stop='end', log=log)


def vector_collision():
    p = program()
    p.emit(isa.packet([isa.vbcst(1, 0, 'i8'), isa.vld(1, 0)]))
    p.at(EXC_VECTOR['small'])
    p.label('handler')
    p.emit(isa.packet([isa.nop()]))
    return dict(name='vector_collision', program=p, stop='handler',
                log='0 X 2 00000000\n1 @ 00000110')


def guarded_vector_packet():
    """A vector op that fails its guard still counts as a vector packet."""
    p = program()
    ops = [isa.vbcst(1, 0, 'i8'), isa.vbcst(2, 0, 'i8', g=('p', 0)),
           isa.varith(3, 1, 1, 'i8', False, 'add')]
    for op in ops:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = f"""
        0 @ 00000000
        0 V 1 {'0' * 32}
        1 @ 00000004
        2 @ 00000008
        2 V 3 {'0' * 32}
        3 @ 0000000c
    """
    return dict(name='guarded_vector_packet', program=p, stop='end', log=log)


def large_build_lanes():
    p = program(8)
    p.emit(isa.packet([isa.movk(1, 0x1234), isa.movk(2, -3)]))
    p.emit(isa.packet([isa.vbcst(1, 1, 'i16')]))
    p.emit(isa.packet([isa.vbcst(2, 2, 'i16')]))
    p.emit(isa.packet([isa.vmacs(1, 1, 2, ow=True)]))
    p.emit(isa.packet([isa.vaccr(0, 3, 1, 1)]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    product = (0x1234 * -3) & (1 << 48) - 1
    log = f"""
        0 @ 00000000
        0 R 1 00001234
        0 R 2 fffffffd
        1 @ 00000008
        1 V 1 {'1234' * 64}
        2 @ 0000000c
        2 V 2 {'fffd' * 64}
        3 @ 00000010
        3 A 1 {f'{product:012x}' * 64}
        4 @ 00000014
        4 V 3 {'ffff' * 64}
        5 @ 00000018
    """
    return dict(name='large_build_lanes', build='large', program=p, stop='end', log=log)


def complex_arithmetic():
    p = program()
    p.emit(isa.packet([isa.movk(1, 0x7fff)]))
    p.emit(isa.packet([isa.mvkh(1, 0x8000)]))
    p.emit(isa.packet([isa.vbcst(1, 1, 'c16')]))
    p.emit(isa.packet([isa.movk(2, 0x0003)]))
    p.emit(isa.packet([isa.mvkh(2, 0x0002)]))
    p.emit(isa.packet([isa.vbcst(2, 2, 'c16')]))
    p.emit(isa.packet([isa.varith(3, 1, 1, 'c16', True, 'conj')]))
    p.emit(isa.packet([isa.varith(4, 1, 2, 'c16', True, 'add')]))
    p.emit(isa.packet([isa.vcmul(2, 2, 2, ow=True)]))
    p.emit(isa.packet([isa.vcmul(2, 2, 2, cj=True)]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = f"""
        0 @ 00000000
        0 R 1 00007fff
        1 @ 00000004
        1 R 1 80007fff
        2 @ 00000008
        2 V 1 {'80007fff' * 4}
        3 @ 0000000c
        3 R 2 00000003
        4 @ 00000010
        4 R 2 00020003
        5 @ 00000014
        5 V 2 {'00020003' * 4}
        6 @ 00000018
        6 V 3 {'7fff7fff' * 4}
        7 @ 0000001c
        7 V 4 {'80027fff' * 4}
        8 @ 00000020
        8 A 2 {('00000000000c' '000000000005') * 4}
        9 @ 00000024
        9 A 2 {('00000000000c' '000000000012') * 4}
        10 @ 00000028
    """
    return dict(name='complex_arithmetic', program=p, stop='end', log=log)


def complex_scalar_operand():
    p = program()
    p.emit(isa.packet([isa.movk(5, 0x7fff)]))
    p.emit(isa.packet([isa.mvkh(5, 0x8001)]))
    p.emit(isa.packet([isa.movk(6, 3)]))
    p.emit(isa.packet([isa.vbcst(1, 6, 'i16')]))
    p.emit(isa.packet([isa.vbcst(4, 6, 'i8')]))
    p.emit(isa.packet([isa.variths(2, 1, 5, 'c16', False, 'add')]))
    p.emit(isa.packet([isa.variths(3, 1, 5, 'c16', True, 'add')]))
    p.emit(isa.packet([isa.vcmps(1, 1, 5, 'c16', 'lt')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = f"""
        0 @ 00000000
        0 R 5 00007fff
        1 @ 00000004
        1 R 5 80017fff
        2 @ 00000008
        2 R 6 00000003
        3 @ 0000000c
        3 V 1 {'0003' * 8}
        4 @ 00000010
        4 V 4 {'03' * 16}
        5 @ 00000014
        5 V 2 {'80048002' * 4}
        6 @ 00000018
        6 V 3 {'80047fff' * 4}
        7 @ 0000001c
        7 L 1 3333
        8 @ 00000020
    """
    return dict(name='complex_scalar_operand', program=p, stop='end', log=log)


CASES = [valu_and_mac, vector_memory, vector_collision, guarded_vector_packet,
         large_build_lanes, complex_arithmetic, complex_scalar_operand]
GROUPS = []
