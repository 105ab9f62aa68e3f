from dv.model import isa
from dv.tests.common import EXC_ENTRY, EXCEPTION_LOG, Case, emit, expect_words, far_targets, \
    fault_operands, finish, log_registers, nops, program, vector_entry

LOG = 0x3000
FAR = 0x2000
MISALIGNED = 3
BIAS = 2          # bits 1:0 that the handler leaves in EBT, which the re-arm ignores


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def build(params):
    prog = program(params)
    itcm = params['itcm_bytes']

    # The handler logs ECAUSE, EBD, EBT and EPC, aligns r12, flips bit 1 of r17
    # (so the first entry misaligns it and the second aligns it again), and moves
    # into EBT the target that it already holds plus ITCM_BYTES and BIAS, so the
    # re-armed branch must land at the target, and a fault in an owed packet
    # must save the target as the instruction set wraps and aligns it.
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    log_registers(prog, EXCEPTION_LOG, 18)
    emit(prog, isa.andi(12, 12, -4))
    emit(prog, isa.alu(17, 17, 25, 'xor'))
    emit(prog, isa.mvc_from(27, 'ebt'))
    emit(prog, isa.movk(28, signed16(itcm + BIAS)))
    emit(prog, isa.mvkh(28, (itcm + BIAS) >> 16))
    emit(prog, isa.alu(27, 27, 28, 'add'))
    emit(prog, isa.mvc_to('ebt', 27))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(18, LOG))
    emit(prog, isa.movk(25, 2))

    # Delay packet 1 of the B misaligns through r12, and delay packet 2 then
    # through r17, so the first RETE re-arms the B with 3 packets owed and the
    # second with 2.
    names = []
    for repeat in range(3):
        name = f'rearm_{repeat}'
        fault_operands(prog)
        emit(prog, isa.movk(17, 0x504))
        emit(prog, isa.b(f'{name}_target'))
        prog.label(f'{name}_fault1')
        emit(prog, isa.ld(1, 12, 0))
        prog.label(f'{name}_fault2')
        emit(prog, isa.ld(2, 17, 0))
        emit(prog, isa.addi(13, 13, 1))
        emit(prog, isa.addi(14, 14, 1))  # skipped
        prog.label(f'{name}_back')
        names.append(name)
    finish(prog)

    far_targets(prog, FAR, names)

    labels = prog.labels

    def check(dtcm, params):
        words = []
        for name in names:
            target = labels[f'{name}_target']
            words += [MISALIGNED, 3, target, labels[f'{name}_fault1']]
            words += [MISALIGNED, 2, target, labels[f'{name}_fault2']]
        return expect_words(dtcm, LOG, words, 'ECAUSE, EBD, EBT and EPC')

    return Case(prog, check=check, plusargs=['+commit_trace'])
