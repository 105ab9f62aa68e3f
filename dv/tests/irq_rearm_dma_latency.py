from dv.model import isa
from dv.tests.common import NMI_LINE, Case, bank_layout, const, delay_fault, emit, far_targets, \
    fault_log_check, fault_operands, finish, irq_script, nmi_counter, program, rearm_nmi_check, \
    retrying_handler

LOG = 0x3000
FAR = 0x2000     # targets, past the lines that fetch holds after the re-arm
LIMIT = 16
DELAYS = 8
BANK = 5
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
MISALIGNED, COLLISION = 3, 2


def build(params):
    prog = program(params)
    width, row = bank_layout(params)

    nmi_counter(prog)

    # The first two delay packets of RETE load from the streamed bank.
    retrying_handler(prog, params, rete_delay=[[isa.ld(24, 22, 0)], [isa.ld(25, 23, 0)]])
    const(prog, 22, LOAD_BASE + BANK * width)
    const(prog, 23, LOAD_BASE + BANK * width + row)
    emit(prog, isa.movk(18, LOG))

    # A delay packet of a B faults, so that RETE re-arms it with 3, 2 or 1
    # packets owed. Far targets have the second delay packet load from the
    # streamed bank, also after the re-arm when the first one faulted.
    misaligned = [isa.ld(1, 12, 0), isa.addi(9, 9, 1)]
    collision = [isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3))]
    far = []
    expected = []
    for slot, fault, cause in ((1, misaligned, MISALIGNED), (2, misaligned, MISALIGNED),
                               (3, collision, COLLISION)):
        for placement in ('far', 'near'):
            for repeat in range(DELAYS):
                name = f'slot{slot}_{placement}_{repeat}'
                target = f'{name}_target'
                fault_operands(prog)
                if placement == 'near':
                    delay_fault(prog, name, [isa.b(target)], slot, fault)
                else:
                    emit(prog, isa.b(target))
                    for position in (1, 2, 3):
                        if position == slot:
                            prog.label(f'{name}_fault')
                            emit(prog, *fault)
                        elif position == 2:
                            emit(prog, isa.ld(26, 22, 0))
                        else:
                            emit(prog, isa.addi(10 + position, 10 + position, 1))
                    emit(prog, isa.addi(14, 14, 1))  # skipped
                    prog.label(f'{name}_back')
                    far.append((slot, name))
                expected.append((name, cause, 4 - slot))
    for register in (11, 12, 13, 14, 15):
        emit(prog, isa.st(register, 18, 1, pi=True))
    finish(prog)

    far_targets(prog, FAR, [name for _, name in far], 11)

    # Each return raises the NMI a cycle later than the one before, from the
    # commit four packets ahead of the RETE.
    labels = prog.labels
    script = irq_script((labels['exception_return'] - 16, 0, NMI_LINE, 0, DELAYS - 1, 0, 0))
    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:16'
    loaded = {labels[f'{name}_target'] for slot, name in far if slot == 1}

    return Case(prog, interrupts=True, check=fault_log_check(prog, LOG, expected),
                sim_check=rearm_nmi_check(len(expected), loaded,
                                          'a target re-armed with three packets owed'),
                plusargs=[script, stream, '+ack_check', f'+latency_lines={1 << NMI_LINE:x}',
                          f'+latency_max={LIMIT}', '+irq_wait_max=3000'])
