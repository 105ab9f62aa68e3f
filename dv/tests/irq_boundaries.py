from dv.model import isa
from dv.tests.common import NMI_LINE, Case, const, emit, finish, irq_script, nops, program, \
    vector_entry

DELAYS = 32  # cycles swept after the start of a pass, longer than one pass
LINES = NMI_LINE + 1
PASSES = LINES * DELAYS
COUNTER = 10


def build(params):
    prog = program(params)

    # vector table and handlers
    for entry in range(LINES):
        vector_entry(prog, params, entry, 'nmi_handler' if entry == 0 else 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.label('nmi_handler')
    emit(prog, isa.addi(21, 21, 1))
    emit(prog, isa.retn())
    nops(prog, 3)
    prog.at(here)

    const(prog, 1, 0xFFFF)
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))
    const(prog, COUNTER, PASSES)

    # One pass holds every kind of boundary: back-edges of both loops, the
    # last pass of each loop and the packet after a SYNC.
    prog.label('pass')
    emit(prog, isa.loopi(1, 'outer', 'outer_end', 2))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.loopi(0, 'inner', 'inner_end', 2))
    emit(prog, isa.addi(3, 3, 1))
    emit(prog, isa.addi(4, 4, 1))
    prog.label('inner')
    emit(prog, isa.addi(6, 6, 1))
    prog.label('inner_end')
    emit(prog, isa.addi(7, 7, 1))
    prog.label('outer_end')
    emit(prog, isa.addi(8, 8, 1))
    emit(prog, isa.sync(0, m=True), isa.addi(COUNTER, COUNTER, -1))
    emit(prog, isa.cmpi(1, COUNTER, 0, 'gt'))
    emit(prog, isa.b('pass', g=('p', 1)))
    nops(prog, 3)
    finish(prog)

    # pass n raises line n mod 17 (16 is the NMI), a growing delay after its start
    raises = [(prog.labels['pass'], index + 1, index % LINES, index // LINES, index // LINES, 0, 0)
              for index in range(PASSES)]
    return Case(prog, plusargs=[irq_script(*raises)], interrupts=True, max_cycles=400000)
