from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, nops, program

LOG = 0x3000
COUNT_A = 5
COUNT_B = 3


def build(params):
    prog = program(params)
    const(prog, 18, LOG)
    emit(prog, isa.movk(7, COUNT_B))
    expected = []

    # [p0] LOOP0 over body A and [!p0] LOOP0 over body B in the next packet:
    # only the setup whose guard passes takes effect.
    for taken in (1, 0):
        name = f'p0_{taken}'
        emit(prog, isa.cmpi(0, 0, 0, 'eq' if taken else 'ne'))
        emit(prog, isa.movk(1, 0))
        emit(prog, isa.movk(2, 0))
        emit(prog, isa.loopi(0, f'{name}_a', f'{name}_a_end', COUNT_A, g=('p', 0)))
        emit(prog, isa.loop(0, f'{name}_b', f'{name}_b_end', 7, g=('!p', 0)))
        emit(prog, isa.nop())
        prog.label(f'{name}_a')
        emit(prog, isa.addi(1, 1, 1))
        nops(prog, 1)
        prog.label(f'{name}_a_end')
        emit(prog, isa.nop())
        prog.label(f'{name}_b')
        emit(prog, isa.addi(2, 2, 1))
        nops(prog, 1)
        prog.label(f'{name}_b_end')
        emit(prog, isa.nop())
        emit(prog, isa.st(1, 18, 1, pi=True))
        emit(prog, isa.st(2, 18, 1, pi=True))
        expected += [COUNT_A, 1] if taken else [1, COUNT_B]
    finish(prog)

    def check(dtcm, params):
        return expect_words(dtcm, LOG, expected, 'passes of bodies A and B')

    return Case(prog, check=check)
