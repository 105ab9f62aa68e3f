from dv.model import isa
from dv.tests.common import Case, NMI_LINE, const, emit, expect_words, finish, irq_script, \
    log_events, nops, program, vector_entry, wait_loop

LOG = 0x3000

# CSR bits
GIE, PGIE, NPGIE, EPGIE, NMI_ACTIVE, EXC_ACTIVE = (1 << bit for bit in range(6))
MISALIGNED = 3

EXPECTED = [
    PGIE,                             # irq 1 handler on entry
    PGIE | NMI_ACTIVE,                # NMI nested in it
    PGIE,                             # irq 1 handler after RETN
    GIE | PGIE,                       # main after RETI
    PGIE | EPGIE | EXC_ACTIVE,        # exception handler on entry
    MISALIGNED,                       # ECAUSE
    PGIE | EPGIE | EXC_ACTIVE,        # irq 4 inside the exception handler
    GIE | PGIE | EPGIE | EXC_ACTIVE,  # exception handler after RETI
    GIE | PGIE | EPGIE,               # main after RETE
]


def log_csr(prog, reg):
    emit(prog, isa.mvc_from(reg, 'csr'))
    emit(prog, isa.st(reg, 18, 1, pi=True))


def build(params):
    prog = program(params)
    for entry, label in ((0, 'nmi_handler'), (2, 'irq1_handler'), (5, 'irq4_handler'),
                         (17, 'exception_handler')):
        vector_entry(prog, params, entry, label)

    here = prog.addr
    prog.at(0x800)
    prog.label('irq1_handler')
    log_csr(prog, 16)
    prog.label('irq1_mark')
    emit(prog, isa.nop())
    wait_loop(prog, 40)
    log_csr(prog, 16)
    emit(prog, isa.reti())
    nops(prog, 3)

    prog.label('nmi_handler')
    log_csr(prog, 15)
    emit(prog, isa.retn())
    nops(prog, 3)

    # The exception handler sets GIE again, takes irq 4, clears GIE and
    # returns past the faulting load.
    prog.label('exception_handler')
    log_csr(prog, 14)
    emit(prog, isa.mvc_from(13, 'ecause'))
    emit(prog, isa.st(13, 18, 1, pi=True), isa.addi(12, 14, GIE))
    emit(prog, isa.mvc_to('csr', 12))
    prog.label('exception_mark')
    emit(prog, isa.nop())
    wait_loop(prog, 40)
    log_csr(prog, 14)
    emit(prog, isa.andi(12, 14, ~GIE & 0xFF))
    emit(prog, isa.mvc_to('csr', 12))
    emit(prog, isa.mvc_to('epc', 29))
    emit(prog, isa.rete())
    nops(prog, 3)

    prog.label('irq4_handler')
    log_csr(prog, 11)
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    # main
    const(prog, 18, LOG)
    const(prog, 1, 1 << 1 | 1 << 4)
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, GIE))
    emit(prog, isa.mvc_to('csr', 2))
    prog.label('raise_irq1')
    emit(prog, isa.nop())
    wait_loop(prog, 60)
    log_csr(prog, 17)

    # misaligned load, resumed after it
    emit(prog, isa.movk(3, 0x502))
    resume = isa.Ref(lambda address, labels: isa.movk(29, labels['after_fault']), 'movk')
    prog.emit(isa.packet([resume]))
    emit(prog, isa.ld(4, 3, 0, size=2))
    prog.label('after_fault')
    log_csr(prog, 17)
    finish(prog)

    labels = prog.labels
    script = irq_script((labels['raise_irq1'], 1, 1, 0, 0, 0, 0),
                        (labels['irq1_mark'], 1, NMI_LINE, 0, 0, 0, 0),
                        (labels['exception_mark'], 1, 4, 0, 0, 0, 0))

    def sim_check(case_dir, result, params):
        taken = [(ident, pc) for _, ident, pc in log_events(case_dir, 'I')]
        problems = []
        if [ident for ident, _ in taken] != [1, NMI_LINE, 4]:
            problems.append(f'interrupts taken {taken}, expected ids 1, NMI, 4')
        elif not labels['irq1_mark'] < taken[1][1] < labels['exception_handler']:
            problems.append(f'NMI returns to {taken[1][1]:08x}, outside the irq 1 handler')
        elif not labels['exception_mark'] < taken[2][1] < labels['irq4_handler']:
            problems.append(f'irq 4 returns to {taken[2][1]:08x}, outside the exception handler')
        return problems + expect_words(result.dtcm, LOG, EXPECTED, 'CSR log')

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+ack_check', '+irq_wait_max=3000'])
