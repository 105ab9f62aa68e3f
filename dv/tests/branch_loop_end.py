from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, nops, program

LOG = 0x3000
COUNT = 3
OUTER, INNER = 2, 3


def log_loop_counts(prog):
    emit(prog, isa.mvc_from(16, 'lc0'))
    emit(prog, isa.mvc_from(17, 'lc1'))
    emit(prog, isa.st(16, 18, 1, pi=True))
    emit(prog, isa.st(17, 18, 1, pi=True))


def single(prog, name, branch_at, take):
    """Five-packet LOOP0 body whose packet branch_at branches out in pass take."""
    emit(prog, isa.movk(9, 1))
    emit(prog, isa.loopi(0, f'{name}_body', f'{name}_end', COUNT))
    nops(prog, 2)
    prog.label(f'{name}_body')
    for position in range(5):
        ops = [isa.addi(10 + position, 10 + position, 1)]
        if position == 0:
            ops = [isa.cmpi(2, 9, take, 'eq')]
        if position == branch_at:
            ops.append(isa.b(f'{name}_out', g=('p', 2)))
        if position == 4:
            prog.label(f'{name}_end')
            ops = [isa.addi(9, 9, 1)] + ops[1:]
        emit(prog, *ops)
    emit(prog, isa.addi(15, 15, 1))
    prog.label(f'{name}_out')
    log_loop_counts(prog)


def nested(prog, name, take):
    """Both loops end on the third delay packet of a branch taken in inner pass take."""
    emit(prog, isa.movk(9, 1))
    emit(prog, isa.loopi(1, f'{name}_outer', f'{name}_end', OUTER))
    nops(prog, 2)
    prog.label(f'{name}_outer')
    emit(prog, isa.loopi(0, f'{name}_inner', f'{name}_end', INNER))
    nops(prog, 2)
    prog.label(f'{name}_inner')
    emit(prog, isa.cmpi(2, 9, take, 'eq'))
    emit(prog, isa.b(f'{name}_out', g=('p', 2)))
    emit(prog, isa.addi(11, 11, 1))
    emit(prog, isa.addi(12, 12, 1))
    prog.label(f'{name}_end')
    emit(prog, isa.addi(9, 9, 1))
    emit(prog, isa.addi(15, 15, 1))
    prog.label(f'{name}_out')
    log_loop_counts(prog)


def build(params):
    prog = program(params)
    const(prog, 18, LOG)
    expected = []

    # loop end as delay packet 1, 2 and 3, in the first and in the last pass
    for branch_at, slot in ((3, 1), (2, 2), (1, 3)):
        for take in (1, COUNT):
            single(prog, f'd{slot}_pass{take}', branch_at, take)
            expected += [COUNT - 1 if take == 1 else 0, 0]

    # both loops ending on the packet after which the branch lands
    for take in (2, INNER, OUTER * INNER):
        nested(prog, f'nested_pass{take}', take)
    expected += [INNER - 2, OUTER, 0, OUTER - 1, 0, 0]
    finish(prog)

    def check(dtcm, params):
        return expect_words(dtcm, LOG, expected, 'LC0 and LC1 after each branch')

    return Case(prog, check=check)
