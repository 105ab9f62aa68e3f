from dv.model import isa
from dv.tests.common import EXC_ENTRY, EXCEPTION_LOG, NMI_LINE, SCRATCH_V, Case, bank_layout, \
    const, emit, far_targets, fault_log_check, fault_operands, finish, irq_script, log_registers, \
    nmi_counter, program, rearm_nmi_check, strided_size, vector_entry

LOG = 0x3000
FAR = 0x2000
STRIDED_BASE = 0x8000
BANK = 3
LIMIT = 16
DELAYS = range(4)  # pin rises this many cycles after the RETE commits
MISALIGNED = 3


def build(params):
    prog = program(params)
    depth = params['vq_depth']
    width, row = bank_layout(params)
    size = strided_size(params)
    fill = isa.vbcst(SCRATCH_V, 3, 'i32')

    nmi_counter(prog)

    # The handler leaves the vector queue with 4 free entries behind one-bank
    # strided loads, each of which holds V1 for 16 or 32 cycles, one more in
    # V1, and every packet of the RETE's shadow, the owed ones included, holds
    # a vector op.
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    log_registers(prog, EXCEPTION_LOG, 18)
    emit(prog, isa.andi(12, 12, -4))
    emit(prog, isa.cmpi(3, 0, 0, 'ne'))
    for k in range(depth - 3):
        emit(prog, isa.vlds(1 + k % 8, 10, 11, size))
    prog.label('exception_return')
    emit(prog, isa.rete())
    for _ in range(3):
        emit(prog, fill)
    prog.at(here)

    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    emit(prog, isa.movk(18, LOG))

    # The first delay packet of each B misaligns, so RETE re-arms the B with
    # all three delay packets owed.
    names = []
    for delay in DELAYS:
        name = f'rearm_{delay}'
        fault_operands(prog)
        emit(prog, isa.b(f'{name}_target'))
        prog.label(f'{name}_fault')
        emit(prog, isa.ld(1, 12, 0), fill)
        emit(prog, isa.addi(16, 16, 1), fill)
        emit(prog, isa.addi(13, 13, 1), fill)
        emit(prog, isa.addi(14, 14, 1))  # skipped
        prog.label(f'{name}_back')
        emit(prog, isa.sync(0x1FE, m=True))
        names.append(name)
    finish(prog)

    far_targets(prog, FAR, names)

    labels = prog.labels
    script = irq_script(*[(labels['exception_return'], count, NMI_LINE, delay, delay, 0, 0)
                          for count, delay in enumerate(DELAYS, 1)])
    targets = {labels[f'{name}_target'] for name in names}
    expected = [(name, MISALIGNED, 3) for name in names]

    return Case(prog, interrupts=True, check=fault_log_check(prog, LOG, expected),
                sim_check=rearm_nmi_check(len(names), targets),
                plusargs=[script, '+ack_check', f'+latency_lines={1 << NMI_LINE:x}',
                          f'+latency_max={LIMIT}', '+irq_wait_max=3000'])
