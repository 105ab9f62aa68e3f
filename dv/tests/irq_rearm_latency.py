from dv.model import isa
from dv.tests.common import NMI_LINE, Case, emit, far_targets, fault_operands, finish, irq_script, \
    nmi_counter, program, rearm_nmi_check, retrying_handler

LOG = 0x3000
FAR = 0x2000     # targets, past the lines that fetch holds after the re-arm
LIMIT = 16
DELAYS = 6


def build(params):
    prog = program(params)

    nmi_counter(prog)

    retrying_handler(prog, params)
    emit(prog, isa.movk(18, LOG))

    # The first delay packet of each B misaligns, so RETE re-arms the B with
    # all three delay packets owed, and the far target is fetched after them.
    # An NMI raised while the handler returns can be taken only at that target.
    names = []
    for repeat in range(DELAYS):
        name = f'rearm_{repeat}'
        fault_operands(prog)
        emit(prog, isa.b(f'{name}_target'))
        emit(prog, isa.ld(1, 12, 0), isa.addi(9, 9, 1))
        emit(prog, isa.addi(11, 11, 1))
        emit(prog, isa.addi(12, 12, 1))
        emit(prog, isa.addi(14, 14, 1))  # skipped
        prog.label(f'{name}_back')
        names.append(name)
    finish(prog)

    far_targets(prog, FAR, names)

    # Each return raises the NMI a cycle later than the one before, from the
    # commit two packets ahead of the RETE.
    labels = prog.labels
    script = irq_script((labels['exception_return'] - 8, 0, NMI_LINE, 0, DELAYS - 1, 0, 0))
    targets = {labels[f'{name}_target'] for name in names}

    return Case(prog, interrupts=True, sim_check=rearm_nmi_check(DELAYS, targets),
                plusargs=[script, '+ack_check', f'+latency_lines={1 << NMI_LINE:x}',
                          f'+latency_max={LIMIT}', '+irq_wait_max=3000'])
