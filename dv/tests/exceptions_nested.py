from dv.model import isa
from dv.tests.common import Case, NMI_LINE, const, emit, finish, irq_script, log_events, nops, \
    program, read_words, vector_entry, wait_loop

LOG = 0x3000
BUS_ERROR_BASE = 0x90000000
CAUSES = [1, 2, 3, 4, 5]  # illegal, collision, misaligned, bus error, loop overflow
CONTEXTS = ['main', 'irq', 'nmi']
NAMES = ['illegal', 'collision', 'misaligned', 'bus', 'overflow']


def faults(prog, params, context):
    """One packet of every cause, each followed by the packet the handler resumes at."""
    def fault(name, ops):
        label = f'{context}_{name}'
        resume = isa.Ref(lambda address, labels: isa.movk(29, labels[f'{label}_resume']),
                         'movk')
        prog.emit(isa.packet([resume]))
        prog.label(f'{label}_fault')
        emit(prog, *ops)
        prog.label(f'{label}_resume')
        emit(prog, isa.nop())

    fault('illegal', [isa.alu(1, 2, 3, 15)])
    fault('collision', [isa.mvc_from(5, 'ier'), isa.addi(5, 5, 1)])
    fault('misaligned', [isa.ld(6, 7, 0, size=1)])
    fault('bus', [isa.ld(6, 8, 0)])

    # the 33rd captured packet of a long body, then the loop is released
    label = f'{context}_overflow'
    resume = isa.Ref(lambda address, labels: isa.movk(29, labels[f'{label}_resume']), 'movk')
    prog.emit(isa.packet([resume]))
    emit(prog, isa.loopi(0, f'{label}_body', f'{label}_end', 2))
    nops(prog, 2)
    prog.label(f'{label}_body')
    for k in range(32):
        emit(prog, isa.addi(9, 9, 1))
    prog.label(f'{label}_fault')
    emit(prog, isa.addi(9, 9, 1))
    for k in range(4):
        emit(prog, isa.addi(9, 9, 1))
    prog.label(f'{label}_end')
    emit(prog, isa.nop())
    # The count is cleared first, because LE0 at 0 would put this code in the
    # body of the still live LOOP0, where it would take the 33rd slot.
    prog.label(f'{label}_resume')
    emit(prog, isa.mvc_to('lc0', 0))
    emit(prog, isa.mvc_to('le0', 0))


def build(params):
    prog = program(params)
    vector_entry(prog, params, 0, 'nmi_handler')
    vector_entry(prog, params, 1, 'irq_handler')
    vector_entry(prog, params, 17, 'exception_handler')
    here = prog.addr
    prog.at(0x800)

    # The exception handler logs ECAUSE, EADDR, EPC and CSR and resumes at r29.
    prog.label('exception_handler')
    for register in ('ecause', 'eaddr', 'epc', 'csr'):
        emit(prog, isa.mvc_from(26, register))
        emit(prog, isa.st(26, 18, 1, pi=True))
    emit(prog, isa.mvc_to('epc', 29))
    emit(prog, isa.rete())
    nops(prog, 3)

    # the irq and NMI handlers raise every cause too
    for name, ret in (('irq_handler', isa.reti), ('nmi_handler', isa.retn)):
        prog.label(name)
        faults(prog, params, name.split('_')[0])
        emit(prog, ret())
        nops(prog, 3)
    prog.at(here)

    const(prog, 18, LOG)
    emit(prog, isa.movk(7, 0x501))
    const(prog, 8, BUS_ERROR_BASE + 0x20)
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))
    faults(prog, params, 'main')
    prog.label('raise_irq')
    emit(prog, isa.nop())
    wait_loop(prog, 120)
    prog.label('raise_nmi')
    emit(prog, isa.nop())
    wait_loop(prog, 120)
    finish(prog)

    labels = prog.labels
    script = irq_script((labels['raise_irq'], 1, 0, 0, 0, 0, 0),
                        (labels['raise_nmi'], 1, NMI_LINE, 0, 0, 0, 0))

    # ECAUSE, EADDR and EPC of every fault; the CSR is left to the log comparison
    def sim_check(case_dir, result, params):
        expected = []
        for context in CONTEXTS:
            for cause, name in zip(CAUSES, NAMES):
                address = {3: 0x501, 4: BUS_ERROR_BASE + 0x20}.get(cause, 0)
                expected.append([cause, address, labels[f'{context}_{name}_fault']])
        found = [read_words(result.dtcm, LOG + 16 * k, 3) for k in range(len(expected))]
        problems = []
        for wanted, got in zip(expected, found):
            if wanted != got:
                problems.append(f'ECAUSE, EADDR, EPC {[hex(v) for v in got]}, '
                                f'expected {[hex(v) for v in wanted]}')
                break
        if [ident for _, ident, _ in log_events(case_dir, 'I')] != [0, NMI_LINE]:
            problems.append('the irq and the NMI were not each taken once')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                axi_error=(BUS_ERROR_BASE, 0x1000, 2),
                plusargs=[script, '+ack_check', '+irq_wait_max=3000'])
