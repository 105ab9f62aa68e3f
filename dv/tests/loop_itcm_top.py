from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, itcm_old_arg, nops, program, \
    wait_loop

LOG = 0x3000
COUNT = 5
OUTER = 3
PATCH = 48    # bytes below the top that the DMA writes while the core is halted


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    labels = prog.labels

    # TOP OF THE ITCM
    # One-op packets from 80 bytes below the top to 0x28. Both sets of words
    # hold a LOOPI 0 with start 3, len 3 and count 5 whose body crosses the
    # top: at 0x10 below it in the loaded words (start 4 below the top, end
    # 0x8) and at 4 below it in the image (start 0x8, end 0x14), which the DMA
    # writes during a halt. An outer LOOPI 1 placed 80 and 40 bytes below the
    # top nests each of them.
    loaded = {}
    here = prog.addr

    def place(offset, op, old=None):
        address = (top + offset) % top
        prog.at(address)
        emit(prog, op)
        if old is not None:
            loaded[address] = old

    place(-80, isa.loopi(1, 3, 20, OUTER))
    place(-76, isa.nop())
    place(-72, isa.nop())
    for offset in range(-68, -40, 4):
        place(offset, isa.addi(7, 7, 1))
    place(-40, isa.loopi(1, 3, 13, OUTER), isa.addi(7, 7, 1))
    place(-36, isa.nop(), isa.addi(7, 7, 1))
    place(-32, isa.nop(), isa.addi(7, 7, 1))
    for offset in (-28, -24, -20):
        place(offset, isa.addi(7, 7, 1))
    place(-16, isa.addi(7, 7, 1), isa.loopi(0, 3, 3, COUNT))
    place(-12, isa.addi(8, 8, 1))
    place(-8, isa.addi(8, 8, 1))
    place(-4, isa.loopi(0, 3, 3, COUNT), isa.addi(6, 6, 1))
    for offset in (0, 4, 8):
        place(offset, isa.addi(6, 6, 1))
    for offset in (12, 16, 20, 24):
        place(offset, isa.addi(9, 9, 1))
    place(28, isa.br(17))
    nops(prog, 3)
    prog.at(here)

    # CASES
    # (name, entry below the top, counts of r6 to r9, LC0, LS0, LE0, LC1, LS1, LE1)
    cases = [
        ('single_16', 16, (4 * COUNT, 0, 2, 4), (0, top - 4, 0x8, 0, 0, 0)),
        ('nested_80', 80, (OUTER * 4 * COUNT, OUTER * 13, OUTER * 2, OUTER + 3),
         (0, top - 4, 0x8, 0, top - 68, 0xc)),
        ('single_4', 4, (2 + COUNT, 0, 0, 3 * COUNT + 1), (0, 0x8, 0x14, 0, top - 68, 0xc)),
        ('nested_40', 40, (OUTER * (2 + COUNT), OUTER * 4, OUTER * 2, OUTER * (3 * COUNT + 1)),
         (0, 0x8, 0x14, 0, top - 28, 0x18)),
    ]
    const(prog, 18, LOG)
    expected = []
    for name, below, counts, loops in cases:
        # The model accepts the new words for packets that run up to 64
        # packets ahead of the write, so the patch waits for more than that.
        if name == 'single_4':
            wait_loop(prog, 100)
            prog.label('patch')
            nops(prog, 8)
        for register in (6, 7, 8, 9):
            emit(prog, isa.movk(register, 0))
        const(prog, 16, top - below)
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(17, labels[f'{name}_back']), f'movk {name}'))
        emit(prog, isa.br(16))
        nops(prog, 3)
        prog.label(f'{name}_back')
        for register, cr in enumerate(('lc0', 'ls0', 'le0', 'lc1', 'ls1', 'le1'), 10):
            emit(prog, isa.mvc_from(register, cr))
        for register in range(6, 16):
            emit(prog, isa.st(register, 18, 1, pi=True))
        expected += list(counts) + list(loops)
    finish(prog)

    old = itcm_old_arg(sorted(loaded.items()))
    halt = f'+halt_at={labels["patch"]:x}:1:0:{top - PATCH:x}:{PATCH:x}'

    # The first two cases run the loaded words, which only a simulation
    # loads, so the counts are checked after it.
    def sim_check(case_dir, result, params):
        problems = expect_words(result.dtcm, LOG, expected,
                                'r6 to r9, LC0, LS0, LE0, LC1, LS1 and LE1 after each case')
        events = [line.split()[1:] for line in result.log if line.split()[1] in ('W', 'H')]
        kinds = [' '.join(fields[:2]) if fields[0] == 'H' else 'W' for fields in events]
        if kinds != ['H halt', 'W', 'H run']:
            problems.append(f'halt and write lines {kinds}, expected a halt, the patch and '
                            f'the resume')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[old, halt])
