from dv.model import isa
from dv.tests.common import Case, axi_access_problems, const, emit, expect_words, finish, \
    first_causes, model_exception_problems, program, skipping_handler

LOG = 0x3000
WORD = 0x2000          # aligned DTCM word for the loads and stores that must not fault on it
BUS_ERROR_BASE = 0x90000000
ILLEGAL, COLLISION, MISALIGNED, LOOP_OVERFLOW = 1, 2, 3, 5
BODY = 32              # one-op packets ahead of the packet that takes the 33rd slot


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    const(prog, 18, LOG)
    const(prog, 20, WORD)
    const(prog, 21, WORD + 1)
    const(prog, 22, BUS_ERROR_BASE)

    # The 33rd packet of the body holds an ADDI beside each other fault, so
    # every fault but the bus error must win over the loop overflow.
    faults = [
        ('misaligned', isa.ld(2, 21, 0), MISALIGNED, WORD + 1),
        ('undefined', isa.encode(2, 7, 0), ILLEGAL, 0),
        ('new', isa.st(5, 20, 0, n=True), ILLEGAL, 0),
        ('two_ctl', isa.nop(), ILLEGAL, 0),
        ('collision', isa.ld(1, 20, 0), COLLISION, 0),
        ('bus', isa.ld(2, 22, 0), LOOP_OVERFLOW, 0),
    ]
    expected = []
    for name, op, cause, address in faults:
        ops = [isa.addi(1, 1, 100), op]
        if name == 'two_ctl':
            ops.append(isa.nop())
        emit(prog, isa.movk(1, 0))
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
        emit(prog, isa.loopi(0, 3, BODY, 2))
        emit(prog, isa.nop())
        emit(prog, isa.nop())
        for _ in range(BODY):
            emit(prog, isa.addi(1, 1, 1))
        prog.label(f'{name}_fault')
        emit(prog, *ops)
        prog.label(f'{name}_after')
        emit(prog, isa.st(26, 18, 1, pi=True))
        emit(prog, isa.st(27, 18, 1, pi=True))
        emit(prog, isa.st(1, 18, 1, pi=True))
        expected += [cause, address, BODY]
    finish(prog)
    labels = prog.labels

    def check(dtcm, params):
        return expect_words(dtcm, LOG, expected, 'ECAUSE, EADDR and r1 of each fault')

    def sim_check(case_dir, result, params):
        problems = model_exception_problems(case_dir, result)
        raised = first_causes(case_dir)
        for name, _, cause, _ in faults:
            found = raised.get(labels[f'{name}_fault'])
            if found != cause:
                problems.append(f'{name}: exception {found} at the 33rd packet, expected {cause}')
        return problems + axi_access_problems(case_dir)

    return Case(prog, check=check, sim_check=sim_check, axi_error=(BUS_ERROR_BASE, 0x1000, 2),
                plusargs=['+commit_trace', '+ack_check'])
