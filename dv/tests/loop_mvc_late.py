from dv.model import isa
from dv.tests.common import Case, const, emit, finish, program

LOG = 0x3000
COUNT = 5
BODY = 8     # packets b0 to b7 after the setup
END = 5      # b5 ends the loop as set up
MOVE_PASS = 2
LATE_LE = 'fewer than 3 packets before its old end packet'


def build(params):
    prog = program(params)
    const(prog, 18, LOG)

    # The move sits one or two packets ahead of the end packet and either
    # clears LC, which ends the loop there, or moves LE on to b7. The end
    # packet has left assembly before the move commits, so its back-edge
    # decision must wait for that commit. The moves to LE break the rule on
    # the old end packet, which the model flags, and run as the core runs them.
    for n in (0, 1):
        for register in ('lc', 'le'):
            for distance in (1, 2):
                name = f'loop{n}_{register}_{distance}'
                if register == 'lc':
                    emit(prog, isa.movk(1, 0))
                else:
                    target = isa.Ref(lambda address, labels, name=name:
                                     isa.movk(1, labels[f'{name}_b7']), 'movk')
                    prog.emit(isa.packet([target]))
                for reg in range(9, 18):
                    emit(prog, isa.movk(reg, 0))
                emit(prog, isa.loopi(n, f'{name}_b0', f'{name}_b{END}', COUNT))
                emit(prog, isa.nop())
                emit(prog, isa.nop())
                for k in range(BODY):
                    prog.label(f'{name}_b{k}')
                    if k == 0:
                        emit(prog, isa.addi(9, 9, 1))
                    elif k == 1:
                        emit(prog, isa.cmpi(3, 9, MOVE_PASS, 'eq'))
                    elif k == END - distance:
                        emit(prog, isa.mvc_to(f'{register}{n}', 1, g=('p', 3)),
                             isa.addi(10 + k, 10 + k, 1))
                    else:
                        emit(prog, isa.addi(10 + k, 10 + k, 1))
                emit(prog, isa.mvc_from(2, f'lc{n}'))
                for reg in (9,) + tuple(range(12, 18)) + (2,):
                    emit(prog, isa.st(reg, 18, 1, pi=True))
    finish(prog)
    return Case(prog, flags=[LATE_LE])
