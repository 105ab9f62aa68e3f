from dv.model import isa
from dv.tests.common import EXCEPTION_LOG, Case, const, emit, expect_words, finish, \
    logging_handler, nops, program

LOG = 0x3000
ILLEGAL = 1


def build(params):
    prog = program(params)

    # The exception handler logs ECAUSE, EBD, EBT and EPC and resumes at r29.
    logging_handler(prog, params, EXCEPTION_LOG)

    const(prog, 18, LOG)
    const(prog, 10, 0x500)
    emit(prog, isa.vbcst(3, 10, 'i32'))
    emit(prog, isa.sync(1 << 3))
    emit(prog, isa.cmpi(1, 0, 0, 'eq'))  # p1 = 1
    expected = []

    def branch_case(name, taken, third, second=None, first=None, legal=False):
        """A branch whose delay packets hold the given ops; a fault resumes at name_resume."""
        resume = isa.Ref(lambda address, labels: isa.movk(29, labels[f'{name}_resume']), 'movk')
        prog.emit(isa.packet([resume]))
        prog.label(f'{name}_branch')
        emit(prog, isa.b(f'{name}_target', g=('p' if taken else '!p', 1)))
        emit(prog, *(first or [isa.addi(11, 11, 1)]))
        emit(prog, *(second or [isa.addi(12, 12, 1)]))
        prog.label(f'{name}_third')
        emit(prog, *third)
        prog.label(f'{name}_resume')
        emit(prog, isa.addi(13, 13, 1))
        emit(prog, isa.addi(14, 14, 1))  # reached only when the branch is not taken
        prog.label(f'{name}_target')
        emit(prog, isa.addi(15, 15, 1))
        if not legal:
            expected.append((name, taken))

    # A scalar load or store in the third delay packet is illegal whether the
    # branch is taken or not. RETE re-arms a taken branch for one more packet.
    branch_case('ld_taken', True, [isa.ld(2, 10, 0)])
    branch_case('st_taken', True, [isa.st(2, 10, 1)])
    branch_case('ld_not_taken', False, [isa.ld(2, 10, 0)])
    branch_case('st_not_taken', False, [isa.st(2, 10, 1, size=1)])

    # VEXT in the third, a load in the second and a store in the first are legal
    branch_case('legal', True, [isa.vext(4, 3, 0, 2)], second=[isa.ld(5, 10, 0)],
                first=[isa.st(10, 10, 2)], legal=True)
    nops(prog, 2)
    finish(prog)
    labels = prog.labels

    def check(dtcm, params):
        words = []
        for name, taken in expected:
            words += [ILLEGAL, 1 if taken else 0, labels[f'{name}_target'] if taken else 0,
                      labels[f'{name}_third']]
        return expect_words(dtcm, LOG, words, 'ECAUSE, EBD, EBT and EPC')

    return Case(prog, check=check)
