from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, vector_entry

LINES = 4


def build(params):
    prog = program(params)

    # handlers: irq 0 to 3 and the NMI
    for irq in range(LINES):
        vector_entry(prog, params, irq + 1, 'irq_handler')
    vector_entry(prog, params, 0, 'nmi_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.mvc_from(21, 'irp'))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.label('nmi_handler')
    emit(prog, isa.addi(22, 22, 1))
    emit(prog, isa.retn())
    nops(prog, 3)
    prog.at(here)

    # enable, then nested loops of plain work
    const(prog, 1, (1 << LINES) - 1)
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))
    const(prog, 10, 0x2000)
    emit(prog, isa.loopi(1, 'outer', 'end', 12))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.addi(3, 3, 1))
    emit(prog, isa.loopi(0, 'inner', 'end', 10))
    nops(prog, 2)
    prog.label('inner')
    emit(prog, isa.addi(4, 4, 2), isa.st(4, 10, 1, pi=True))
    emit(prog, isa.ld(5, 10, -1))
    prog.label('end')
    emit(prog, isa.addi(6, 6, 1))
    nops(prog, 2)
    finish(prog)
    return Case(prog, interrupts=True,
                plusargs=['+irq_rate=15', '+irq_mask=f', '+irq_hold=6', '+nmi_rate=2'])
