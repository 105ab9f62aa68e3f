from dv.model import isa
from dv.tests.common import Case, const, emit, fault_log_check, fault_operands, finish, nops, \
    program, retrying_handler

LOG = 0x3000
TARGETS = 0x400  # landing blocks, above the vector table of every build
COLLISION, MISALIGNED = 2, 3

MISALIGNED_LOAD = [isa.ld(1, 12, 0), isa.addi(9, 9, 1)]
GUARDED_COLLISION = [isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3))]


def build(params):
    prog = program(params)
    top = params['itcm_bytes']

    retrying_handler(prog, params)
    const(prog, 18, LOG)

    # CASES
    # (name, branch kind, value added to the target in the BR register,
    # faulting delay packet or 0, fault ops, offset of the branch below the top)
    # A misaligned load is illegal in the third delay packet, so that one
    # faults on a write collision that the handler removes by clearing p3.
    cases = [
        ('b_first', 'b', 0, 1, MISALIGNED_LOAD, 0x40),
        ('b_second', 'b', 0, 2, MISALIGNED_LOAD, 0x60),
        ('b_third', 'b', 0, 3, GUARDED_COLLISION, 0x80),
        ('br_first', 'br', top, 1, MISALIGNED_LOAD, 0xa0),
        ('br_second', 'br', top, 2, MISALIGNED_LOAD, 0xc0),
        ('br_third', 'br', top, 3, GUARDED_COLLISION, 0xe0),
        ('br_high_first', 'br', 0x7fff0000 + top, 1, MISALIGNED_LOAD, 0x100),
        ('b_land', 'b', 0, 0, None, 0x120),
        ('br_land', 'br', top, 0, None, 0x140),
        ('b_across_second', 'b', 0, 2, MISALIGNED_LOAD, 0x8),
    ]
    expected = []
    for index, (name, kind, added, slot, fault, below) in enumerate(cases):
        target = TARGETS + 0x20 * index
        here = prog.addr

        # Landing block, which returns through r17
        prog.at(target)
        prog.label(f'{name}_target')
        emit(prog, isa.addi(15, 15, 1))
        emit(prog, isa.br(17))
        nops(prog, 3)

        # Branch block near the top. The B offset and the BR register both
        # reach past ITCM_BYTES, and b_across also places its delay packets
        # over the top.
        prog.at(top - below)
        if kind == 'b':
            emit(prog, isa.b((target + top - prog.addr) // 4))
        else:
            emit(prog, isa.br(19))
        for position in (1, 2, 3):
            prog.at(prog.addr % top)
            if position == slot:
                prog.label(f'{name}_fault')
                emit(prog, *fault)
            else:
                emit(prog, isa.addi(10 + position, 10 + position, 1))
        emit(prog, isa.addi(14, 14, 1))  # skipped
        prog.at(here)

        # Call from the boot code
        if slot:
            fault_operands(prog)
            expected.append((name, COLLISION if fault is GUARDED_COLLISION else MISALIGNED,
                             4 - slot))
        const(prog, 19, target + added)
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(17, labels[f'{name}_back']), f'movk {name}'))
        const(prog, 16, top - below)
        emit(prog, isa.br(16))
        nops(prog, 3)
        prog.label(f'{name}_back')

    for register in (11, 12, 13, 14, 15):
        emit(prog, isa.st(register, 18, 1, pi=True))
    finish(prog)

    return Case(prog, check=fault_log_check(prog, LOG, expected))
