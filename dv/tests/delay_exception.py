from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, nops, program, \
    retrying_handler

LOG = 0x3000
COLLISION, MISALIGNED = 2, 3


def build(params):
    prog = program(params)

    retrying_handler(prog, params)
    const(prog, 18, LOG)
    expected = []

    def branch_case(name, slot, fault):
        emit(prog, isa.movk(12, 0x502))
        emit(prog, isa.cmpi(3, 0, 0, 'eq'))  # p3 = 1
        prog.label(f'{name}_branch')
        emit(prog, isa.b(f'{name}_target'))
        for position in (1, 2, 3):
            if position == slot:
                prog.label(f'{name}_fault')
                emit(prog, *fault)
            else:
                emit(prog, isa.addi(10 + position, 10 + position, 1))
        emit(prog, isa.addi(14, 14, 1))  # skipped
        prog.label(f'{name}_target')
        emit(prog, isa.addi(15, 15, 1))
        nops(prog, 2)

    # misaligned loads in delay packets 1 and 2, and a write collision that a
    # failing guard removes in delay packet 3
    branch_case('first', 1, [isa.ld(1, 12, 0), isa.addi(11, 11, 1)])
    branch_case('second', 2, [isa.ld(2, 12, 0)])
    branch_case('third', 3, [isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3))])
    expected = [('first', MISALIGNED, 3), ('second', MISALIGNED, 2), ('third', COLLISION, 1)]
    emit(prog, isa.st(11, 18, 1, pi=True))
    emit(prog, isa.st(12, 18, 1, pi=True))
    emit(prog, isa.st(13, 18, 1, pi=True))
    emit(prog, isa.st(14, 18, 1, pi=True))
    emit(prog, isa.st(15, 18, 1, pi=True))
    finish(prog)
    labels = prog.labels

    def check(dtcm, params):
        words = []
        for name, cause, owed in expected:
            words += [cause, owed, labels[f'{name}_target'], labels[f'{name}_fault']]
        return expect_words(dtcm, LOG, words, 'ECAUSE, EBD, EBT and EPC')

    return Case(prog, check=check)
