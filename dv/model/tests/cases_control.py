from dv.model import isa
from dv.model.tests.common import EXC_VECTOR, program


def branch_delay():
    p = program()
    p.emit(isa.packet([isa.b('target')]))
    for rd in (1, 2, 3, 4):
        p.emit(isa.packet([isa.movk(rd, rd)]))
    p.at(0x20)
    p.label('target')
    p.emit(isa.packet([isa.movk(5, 5)]))
    p.emit(isa.packet([isa.movk(7, 0x40), isa.br(7, n=True)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.b(0)]))
    p.at(EXC_VECTOR['small'])
    p.emit(isa.packet([isa.mvc_from(8, 'ebt')]))
    p.emit(isa.packet([isa.mvc_from(9, 'ebd')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        1 R 1 00000001
        2 @ 00000008
        2 R 2 00000002
        3 @ 0000000c
        3 R 3 00000003
        4 @ 00000020
        4 R 5 00000005
        5 @ 00000024
        5 R 7 00000040
        6 @ 0000002c
        7 @ 00000030
        8 X 1 00000034
        9 @ 00000110
        9 R 8 00000040
        10 @ 00000114
        10 R 9 00000001
        11 @ 00000118
    """
    return dict(name='branch_delay', program=p, stop='end', log=log)


def shadow_illegal():
    cases = []
    forms = {
        'sync_in_delay': (1, isa.sync(0)),
        'branch_untaken_shadow': (2, isa.b(0)),
        'load_third_delay': (3, isa.ld(1, 0, 0)),
        'store_third_delay': (3, isa.st(1, 0, 0)),
        'istp_move_in_delay': (2, isa.mvc_to('istp', 1)),
    }
    for name, (position, op) in forms.items():
        p = program()
        p.emit(isa.packet([isa.b(0x40, g=('p', 1))]))
        for k in range(1, 4):
            p.emit(isa.packet([op if k == position else isa.nop()]))
        p.at(EXC_VECTOR['small'])
        p.label('handler')
        p.emit(isa.packet([isa.nop()]))
        log = ['0 @ 00000000'] + [f'{k} @ {4 * k:08x}' for k in range(1, position)]
        log += [f'{position} X 1 {4 * position:08x}', f'{position + 1} @ 00000110']
        cases.append(dict(name=f'illegal_{name}', program=p, stop='handler',
                          log='\n'.join(log)))

    # An untaken branch still has its shadow, then falls through
    p = program()
    p.emit(isa.packet([isa.b(0x40, g=('p', 1))]))
    for _ in range(3):
        p.emit(isa.packet([isa.nop()]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    cases.append(dict(name='shadow_untaken_falls_through', program=p, stop='end',
                      log='0 @ 00000000\n1 @ 00000004\n2 @ 00000008\n3 @ 0000000c\n'
                          '4 @ 00000010'))
    return cases


def return_from_exception():
    p = program()
    p.data(4, [0x34, 0x12])
    p.emit(isa.packet([isa.movk(1, 3)]))
    p.emit(isa.packet([isa.b('target')]))
    p.emit(isa.packet([isa.ld(2, 1, 0, size='h')]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.nop()]))
    p.at(0x40)
    p.label('target')
    p.emit(isa.packet([isa.mvc_from(3, 'csr')]))
    p.at(EXC_VECTOR['small'])
    p.emit(isa.packet([isa.movk(1, 4)]))
    p.emit(isa.packet([isa.rete()]))
    for _ in range(3):
        p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 00000003
        1 @ 00000004
        2 X 3 00000008
        3 @ 00000110
        3 R 1 00000004
        4 @ 00000114
        5 @ 00000118
        6 @ 0000011c
        7 @ 00000120
        8 @ 00000008
        8 R 2 00001234
        9 @ 0000000c
        10 @ 00000010
        11 @ 00000040
        11 R 3 00000000
    """
    return dict(name='return_from_exception', program=p, stop='target', log=log)


def one_packet_loop():
    p = program()
    p.emit(isa.packet([isa.loopi(0, 3, 0, 3)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.addi(1, 1, 1)]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        2 @ 00000008
        3 @ 0000000c
        3 R 1 00000001
        4 @ 0000000c
        4 R 1 00000002
        5 @ 0000000c
        5 R 1 00000003
        6 @ 00000010
    """
    return dict(name='one_packet_loop', program=p, stop='end', log=log)


def nested_loops():
    p = program()
    p.emit(isa.packet([isa.loopi(1, 2, 4, 2)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.loopi(0, 3, 1, 2)]))
    p.emit(isa.packet([isa.addi(2, 2, 1)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.addi(1, 1, 1)]))
    p.emit(isa.packet([isa.addi(3, 3, 1)]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        2 @ 00000008
        3 @ 0000000c
        3 R 2 00000001
        4 @ 00000010
        5 @ 00000014
        5 R 1 00000001
        6 @ 00000018
        6 R 3 00000001
        7 @ 00000014
        7 R 1 00000002
        8 @ 00000018
        8 R 3 00000002
        9 @ 00000008
        10 @ 0000000c
        10 R 2 00000002
        11 @ 00000010
        12 @ 00000014
        12 R 1 00000003
        13 @ 00000018
        13 R 3 00000003
        14 @ 00000014
        14 R 1 00000004
        15 @ 00000018
        15 R 3 00000004
        16 @ 0000001c
    """
    return dict(name='nested_loops', program=p, stop='end', log=log)


def branch_lands_after_loop_end():
    p = program()
    p.emit(isa.packet([isa.loopi(0, 1, 3, 5)]))
    p.emit(isa.packet([isa.b(15)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.addi(1, 1, 1)]))
    p.at(0x40)
    p.emit(isa.packet([isa.mvc_from(2, 'lc0')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        2 @ 00000008
        3 @ 0000000c
        4 @ 00000010
        4 R 1 00000001
        5 @ 00000040
        5 R 2 00000004
        6 @ 00000044
    """
    return dict(name='branch_lands_after_loop_end', program=p, stop='end', log=log)


def loop_end_in_delay_packets():
    p = program()
    p.emit(isa.packet([isa.loopi(0, 1, 3, 2)]))
    p.emit(isa.packet([isa.addi(1, 1, 1)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.b(13)]))
    p.emit(isa.packet([isa.addi(2, 2, 1)]))
    p.at(0x40)
    p.emit(isa.packet([isa.mvc_from(3, 'lc0')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        1 R 1 00000001
        2 @ 00000008
        3 @ 0000000c
        4 @ 00000010
        4 R 2 00000001
        5 @ 00000004
        5 R 1 00000002
        6 @ 00000008
        7 @ 00000040
        7 R 3 00000001
        8 @ 00000044
    """
    return dict(name='loop_end_in_delay_packets', program=p, stop='end', log=log)


def loop_overflow():
    p = program()
    p.emit(isa.packet([isa.loopi(0, 1, 40, 2)]))
    for _ in range(41):
        p.emit(isa.packet([isa.nop()]))
    p.at(EXC_VECTOR['small'])
    p.label('handler')
    p.emit(isa.packet([isa.nop()]))
    log = [f'{k} @ {4 * k:08x}' for k in range(33)]
    log += ['33 X 5 00000084', '34 @ 00000110']
    return dict(name='loop_overflow', program=p, stop='handler', log='\n'.join(log))


def interrupt_replay():
    p = program()
    for op in [isa.movk(1, 1), isa.mvc_to('ier', 1), isa.movk(2, 0x400), isa.mvc_to('istp', 2),
               isa.movk(2, 1), isa.mvc_to('csr', 2), isa.addi(3, 3, 1), isa.mvc_from(6, 'csr')]:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    p.at(0x410)
    p.emit(isa.packet([isa.mvc_from(4, 'csr')]))
    p.emit(isa.packet([isa.mvc_from(5, 'irp')]))
    p.emit(isa.packet([isa.reti()]))
    for _ in range(3):
        p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 00000001
        1 @ 00000004
        1 C 1 00000001
        2 @ 00000008
        2 R 2 00000400
        3 @ 0000000c
        3 C 3 00000400
        4 @ 00000010
        4 R 2 00000001
        5 @ 00000014
        5 C 0 00000001
        6 I 0 00000018
        6 @ 00000410
        6 R 4 00000002
        7 @ 00000414
        7 R 5 00000018
        8 @ 00000418
        9 @ 0000041c
        10 @ 00000420
        11 @ 00000424
        12 @ 00000018
        12 R 3 00000001
        13 @ 0000001c
        13 R 6 00000003
        14 @ 00000020
    """
    return dict(name='interrupt_replay', program=p, stop='end', log=log, replay=[('irq', 6, 0)])


def bus_error_replay():
    p = program()
    p.emit(isa.packet([isa.mvkh(1, 0x10)]))
    p.emit(isa.packet([isa.ld(2, 1, 1, size='w')]))
    p.at(EXC_VECTOR['small'])
    p.emit(isa.packet([isa.mvc_from(3, 'eaddr')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 1 00100000
        1 X 4 00000004
        2 @ 00000110
        2 R 3 00100004
        3 @ 00000114
    """
    return dict(name='bus_error_replay', program=p, stop='end', log=log,
                replay=[('bus_error', 1)])


def nmi_replay():
    p = program()
    for op in [isa.movk(2, 0x400), isa.mvc_to('istp', 2), isa.addi(3, 3, 1),
               isa.mvc_from(6, 'csr')]:
        p.emit(isa.packet([op]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    p.at(0x400)
    p.emit(isa.packet([isa.mvc_from(4, 'csr')]))
    p.emit(isa.packet([isa.mvc_from(5, 'nrp')]))
    p.emit(isa.packet([isa.retn()]))
    for _ in range(3):
        p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        0 R 2 00000400
        1 @ 00000004
        1 C 3 00000400
        2 I 16 00000008
        2 @ 00000400
        2 R 4 00000010
        3 @ 00000404
        3 R 5 00000008
        4 @ 00000408
        5 @ 0000040c
        6 @ 00000410
        7 @ 00000414
        8 @ 00000008
        8 R 3 00000001
        9 @ 0000000c
        9 R 6 00000000
        10 @ 00000010
    """
    return dict(name='nmi_replay', program=p, stop='end', log=log, replay=[('irq', 2, 16)])


def loop_counts():
    p = program()
    p.emit(isa.packet([isa.loopi(0, 3, 0, 0)]))
    p.emit(isa.packet([isa.movk(5, 2)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.addi(1, 1, 1)]))
    p.emit(isa.packet([isa.loop(1, 3, 0, 5)]))
    p.emit(isa.packet([isa.mvc_from(6, 'lc0')]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.addi(2, 2, 1)]))
    p.emit(isa.packet([isa.mvc_from(7, 'lc1')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        1 R 5 00000002
        2 @ 00000008
        3 @ 0000000c
        3 R 1 00000001
        4 @ 00000010
        5 @ 00000014
        5 R 6 00000000
        6 @ 00000018
        7 @ 0000001c
        7 R 2 00000001
        8 @ 0000001c
        8 R 2 00000002
        9 @ 00000020
        9 R 7 00000000
        10 @ 00000024
    """
    return dict(name='loop_counts', program=p, stop='end', log=log)


def loop_count_zero():
    p = program()
    p.emit(isa.packet([isa.loopi(0, 3, 0, 0)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.mvc_from(6, 'lc0')]))
    p.emit(isa.packet([isa.loop(1, 3, 0, 0)]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.nop()]))
    p.emit(isa.packet([isa.mvc_from(7, 'lc1')]))
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = """
        0 @ 00000000
        1 @ 00000004
        2 @ 00000008
        3 @ 0000000c
        3 R 6 00000000
        4 @ 00000010
        5 @ 00000014
        6 @ 00000018
        7 @ 0000001c
        7 R 7 00000000
        8 @ 00000020
    """
    return dict(name='loop_count_zero', program=p, stop='end', log=log)


def pc_wrap():
    top = isa.BUILDS['small']['itcm_bytes']
    p = program()
    p.at(top - 8)
    p.emit(isa.packet([isa.movk(1, 1)]))
    p.emit(isa.packet([isa.b(top // 4 + 8)]))
    p.at(0)
    for rd in (2, 3, 4):
        p.emit(isa.packet([isa.movk(rd, rd)]))
    p.at(0x1c)
    p.label('end')
    p.emit(isa.packet([isa.nop()]))
    log = f"""
        0 @ {top - 8:08x}
        0 R 1 00000001
        1 @ {top - 4:08x}
        2 @ 00000000
        2 R 2 00000002
        3 @ 00000004
        3 R 3 00000003
        4 @ 00000008
        4 R 4 00000004
        5 @ 0000001c
    """
    return dict(name='pc_wrap', program=p, stop='end', log=log, boot=top - 8)


CASES = [loop_count_zero, pc_wrap, branch_delay, return_from_exception, one_packet_loop, nested_loops,
         branch_lands_after_loop_end, loop_end_in_delay_packets, loop_overflow,
         interrupt_replay, bus_error_replay, nmi_replay, loop_counts]
GROUPS = [shadow_illegal]
