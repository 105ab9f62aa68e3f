from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, const, emit, finish, nops, program, vector_entry

LOAD_BASE = 0x4000
HIGH_BITS = (0, 1, 0x7FFF, 0xFFFF)  # upper halves added to the target address


def build(params):
    prog = program(params)
    itcm = params['itcm_bytes']

    # The handler keeps EPC and returns past the faulting load.
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    emit(prog, isa.mvc_from(25, 'epc'))
    emit(prog, isa.addi(24, 25, 4))
    emit(prog, isa.mvc_to('epc', 24))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)

    const(prog, 12, LOAD_BASE + 2)
    const(prog, 13, LOAD_BASE + 0x100)

    # BR to a target with bits set above the ITCM, whose packets use their
    # own address: a misaligned load at the target saves it in EPC.
    for high in HIGH_BITS:
        for extra in (0, itcm):
            name = f'wrap_{high:x}_{extra:x}'
            def value(labels, name=name, high=high, extra=extra):
                return (labels[f'{name}_target'] + extra + (high << 16)) & 0xFFFFFFFF

            emit(prog, isa.Ref(lambda address, labels, value=value:
                               isa.movk(16, value(labels) & 0xFFFF), f'movk {name}'))
            emit(prog, isa.Ref(lambda address, labels, value=value:
                               isa.mvkh(16, value(labels) >> 16), f'mvkh {name}'))
            emit(prog, isa.br(16))
            nops(prog, 3)
            emit(prog, isa.addi(9, 9, 1))  # skipped
            prog.label(f'{name}_target')
            emit(prog, isa.ld(26, 12, 0))
            emit(prog, isa.st(25, 13, 0))
            emit(prog, isa.addi(13, 13, 4))
    finish(prog)
    return Case(prog)
