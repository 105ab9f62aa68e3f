from dv.model import isa
from dv.tests.common import Case, NMI_LINE, emit, finish, irq_script, log_events, nops, program, \
    vector_entry, wait_loop

HANDLER_PACKETS = 40


def build(params):
    prog = program(params)
    vector_entry(prog, params, 0, 'nmi_handler')
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('nmi_handler')
    emit(prog, isa.addi(20, 20, 1))
    nops(prog, HANDLER_PACKETS // 2)
    prog.label('nmi_release')
    nops(prog, HANDLER_PACKETS // 2)
    emit(prog, isa.retn())
    nops(prog, 3)
    prog.label('irq_handler')
    emit(prog, isa.addi(21, 21, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # held until the handler clears it: taken once, and irq 0 waits for RETN
    prog.label('raise_once')
    emit(prog, isa.nop())
    wait_loop(prog, 100)

    # still high at RETN: taken again after it, never inside the handler
    prog.label('raise_long')
    emit(prog, isa.nop())
    wait_loop(prog, 120)
    wait_loop(prog, 60)
    finish(prog)

    labels = prog.labels
    script = irq_script((labels['raise_once'], 1, NMI_LINE, 0, 0, 0, labels['nmi_release']),
                        (labels['nmi_release'], 1, 0, 0, 0, 0, 0),
                        (labels['raise_long'], 1, NMI_LINE, 0, 0, 2 * HANDLER_PACKETS, 0))

    def sim_check(case_dir, result, params):
        taken = [ident for packet, ident, pc in log_events(case_dir, 'I')]
        if taken[:2] != [NMI_LINE, 0]:
            return [f'first entries {taken[:2]}, expected the NMI once and then irq 0']
        if taken[2:] != [NMI_LINE, NMI_LINE]:
            return [f'entries for the long NMI level {taken[2:]}, expected two']
        return []

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+ack_check', '+irq_wait_max=3000'])
