from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, program
from dv.tests.loop_ls_move import SHORT

LOG = 0x3000
COUNT = 5
BODY = 8      # packets b0 to b7 after the setup
END = 6       # b6 ends the loop as set up
MOVE_AT = 2   # b2 holds the guarded MVC, 4 packets before the end, short for LS
CHANGES = [('le0', 5), ('lc0', 2), ('ls0', 3), ('le0', 7)]


def expected_counts(register, value, move_pass):
    """Executions of b0 to b7 by the loop rules, the MVC taking effect after b2."""
    counts = [0] * BODY
    start, end, count = 0, END, COUNT
    pc, passes = 0, 1
    while pc < BODY:
        counts[pc] += 1
        if pc == MOVE_AT and passes == move_pass:
            if register == 'lc0':
                count = value
            elif register == 'ls0':
                start = value
            else:
                end = value
        if pc == end and count > 1:
            count -= 1
            pc, passes = start, passes + 1
        else:
            if pc == end:
                count = 0
            pc += 1
    return counts


def build(params):
    prog = program(params)
    const(prog, 18, LOG)
    expected = []
    for number, (register, value) in enumerate(CHANGES):
        for move_pass in (1, 2):
            name = f'block{number}_{move_pass}'
            # the value to move: a packet address or a count
            if register == 'lc0':
                emit(prog, isa.movk(1, value))
            else:
                target = isa.Ref(lambda address, labels, name=name, value=value:
                                 isa.movk(1, labels[f'{name}_b{value}']), 'movk')
                prog.emit(isa.packet([target]))
            for reg in range(9, 18):
                emit(prog, isa.movk(reg, 0))
            emit(prog, isa.loopi(0, f'{name}_b0', f'{name}_b{END}', COUNT))
            emit(prog, isa.nop())
            emit(prog, isa.nop())
            for k in range(BODY):
                prog.label(f'{name}_b{k}')
                if k == 0:
                    emit(prog, isa.addi(9, 9, 1))
                elif k == 1:
                    emit(prog, isa.cmpi(3, 9, move_pass, 'eq'))
                elif k == MOVE_AT:
                    emit(prog, isa.mvc_to(register, 1, g=('p', 3)), isa.addi(10 + k, 10 + k, 1))
                else:
                    emit(prog, isa.addi(10 + k, 10 + k, 1))
            for k in (0,) + tuple(range(2, BODY)):
                emit(prog, isa.st(9 if k == 0 else 10 + k, 18, 1, pi=True))
            counts = expected_counts(register, value, move_pass)
            expected += [counts[0]] + counts[2:]
    finish(prog)

    def check(dtcm, params):
        return expect_words(dtcm, LOG, expected, 'packet counts')

    return Case(prog, check=check, flags=[SHORT])
