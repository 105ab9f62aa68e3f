from dv.model import isa
from dv.tests.common import Case, NMI_LINE, const, emit, expect_words, finish, irq_script, \
    log_events, nops, program, wait_loop

LOG = 0x3000
ORDER = [2, 9, 14, 5, NMI_LINE, 0, 7, 15]
GIE, PGIE, NPGIE, NMI_ACTIVE = 0x01, 0x02, 0x04, 0x10


def handler_csr(order):
    """CSR as each handler reads it, from main code running with GIE set."""
    csr = GIE
    values = []
    for ident in order:
        if ident == NMI_LINE:
            csr = (csr & ~NPGIE) | (NPGIE if csr & GIE else 0) | NMI_ACTIVE
        else:
            csr = (csr & ~PGIE) | (PGIE if csr & GIE else 0)
        csr &= ~GIE
        values.append(csr)
        if ident == NMI_LINE:
            csr = (csr | GIE if csr & NPGIE else csr) & ~NMI_ACTIVE
        else:
            csr = csr | GIE if csr & PGIE else csr
    return values


def handlers(prog, params):
    """Every entry loads its id into r19 in its delay packet; the handlers log id and CSR."""
    line = 4 * params['issue_w']
    here = prog.addr
    for entry in range(17):
        ident = NMI_LINE if entry == 0 else entry - 1
        prog.at(entry * line)
        emit(prog, isa.b('nmi_handler' if entry == 0 else 'irq_handler'))
        emit(prog, isa.movk(19, ident))
        nops(prog, 2)
    prog.at(0x800)
    for name, ret in (('irq_handler', isa.reti()), ('nmi_handler', isa.retn())):
        prog.label(name)
        emit(prog, isa.mvc_from(16, 'csr'), isa.st(19, 18, 1, pi=True))
        emit(prog, isa.st(16, 18, 1, pi=True))
        emit(prog, ret)
        nops(prog, 3)
    prog.at(here)


def build(params):
    prog = program(params)
    handlers(prog, params)
    const(prog, 18, LOG)
    const(prog, 1, 1 << 2 | 1 << 9 | 1 << 14)
    emit(prog, isa.mvc_to('ier', 1))

    # lines 14, 9, 2 and 5 rise while GIE is clear; 5 is not enabled
    prog.label('raise_disabled')
    emit(prog, isa.nop())
    wait_loop(prog, 40)
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))
    wait_loop(prog, 120)
    const(prog, 1, 1 << 2 | 1 << 5 | 1 << 9 | 1 << 14)
    emit(prog, isa.mvc_to('ier', 1))
    wait_loop(prog, 60)

    # NMI and three irqs in one cycle
    const(prog, 1, 1 << 0 | 1 << 7 | 1 << 15 | 1 << 5)
    emit(prog, isa.mvc_to('ier', 1))
    prog.label('raise_together')
    emit(prog, isa.nop())
    wait_loop(prog, 120)
    wait_loop(prog, 40)

    # A level that falls before GIE is set is not taken, and neither is a line
    # whose IER bit is clear.
    emit(prog, isa.movk(2, 0))
    emit(prog, isa.mvc_to('csr', 2))
    const(prog, 1, 1 << 3)
    emit(prog, isa.mvc_to('ier', 1))
    prog.label('pulse_disabled')
    emit(prog, isa.nop())
    wait_loop(prog, 40)
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))
    prog.label('raise_masked')
    emit(prog, isa.nop())
    wait_loop(prog, 60)
    finish(prog)

    labels = prog.labels
    script = irq_script(
        (labels['raise_disabled'], 1, 14, 0, 0, 0, 0),
        (labels['raise_disabled'], 1, 9, 1, 1, 0, 0),
        (labels['raise_disabled'], 1, 2, 2, 2, 0, 0),
        (labels['raise_disabled'], 1, 5, 3, 3, 0, 0),
        (labels['raise_together'], 1, NMI_LINE, 0, 0, 0, 0),
        (labels['raise_together'], 1, 0, 0, 0, 0, 0),
        (labels['raise_together'], 1, 7, 0, 0, 0, 0),
        (labels['raise_together'], 1, 15, 0, 0, 0, 0),
        (labels['pulse_disabled'], 1, 3, 0, 0, 12, 0),
        (labels['raise_masked'], 1, 11, 0, 0, 30, 0))

    def sim_check(case_dir, result, params):
        taken = [ident for _, ident, _ in log_events(case_dir, 'I')]
        problems = []
        if taken != ORDER:
            problems.append(f'interrupts taken in order {taken}, expected {ORDER}')
        expected = []
        for ident, csr in zip(ORDER, handler_csr(ORDER)):
            expected += [ident, csr]
        return problems + expect_words(result.dtcm, LOG, expected, 'handler log')

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+ack_check', '+irq_wait_max=3000'])
