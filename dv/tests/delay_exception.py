from dv.model import isa
from dv.tests.common import Case, const, delay_fault, emit, fault_log_check, fault_operands, \
    finish, program, retrying_handler

LOG = 0x3000
COLLISION, MISALIGNED = 2, 3


def build(params):
    prog = program(params)

    retrying_handler(prog, params)
    const(prog, 18, LOG)

    def branch_case(name, slot, fault):
        fault_operands(prog)
        prog.label(f'{name}_branch')
        delay_fault(prog, name, [isa.b(f'{name}_target')], slot, fault)

    # misaligned loads in delay packets 1 and 2, and a write collision that a
    # failing guard removes in delay packet 3
    branch_case('first', 1, [isa.ld(1, 12, 0), isa.addi(11, 11, 1)])
    branch_case('second', 2, [isa.ld(2, 12, 0)])
    branch_case('third', 3, [isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3))])
    expected = [('first', MISALIGNED, 3), ('second', MISALIGNED, 2), ('third', COLLISION, 1)]
    for register in (11, 12, 13, 14, 15):
        emit(prog, isa.st(register, 18, 1, pi=True))
    finish(prog)

    return Case(prog, check=fault_log_check(prog, LOG, expected))
