from dv.model import isa
from dv.tests.common import Case, const, emit, finish, irq_script, itcm_old_arg, itcm_rewrite_arg, \
    line_bytes, log_events, nops, program, rewrite_count_problems
from dv.tests.irq_entry_timing import entry_address

BANK = 5
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
OLD_STEP, NEW_STEP = 1, 100
# irq line, raise delay and pulse length of the withdrawn request, and whether
# a branch shadow keeps it from being taken; every other line, because a
# handler takes more than one vector line
BLOCKS = [(line, line % 3, 1 + line % 4, line % 4 == 1) for line in range(1, 16, 2)]


def build(params):
    prog = program(params)
    line_size = line_bytes(params)
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']

    # Each handler's first packet adds a step that the testbench loads old and
    # the DMA rewrites new. The step is guarded by p6, which is set only for
    # the second request, so a withdrawn request that is taken after all
    # changes nothing. The second request rises after the write response, so
    # it is prioritized after the write and its handler must run the new
    # step. The model allows either copy of a vector line written after the
    # line was enabled, so the check below holds the second request to it.
    old_words = []
    here = prog.addr
    for line, _, _, _ in BLOCKS:
        prog.at(entry_address(params, line))
        emit(prog, isa.addi(20, 20, NEW_STEP, g=('p', 6)))
        old_words.append((entry_address(params, line), isa.addi(20, 20, OLD_STEP, g=('p', 6))))
        emit(prog, isa.reti())
        nops(prog, 3)
    prog.at(here)

    const(prog, 12, LOAD_BASE + BANK * width)
    const(prog, 15, LOAD_BASE + BANK * width + row)
    emit(prog, isa.movk(30, 0))
    emit(prog, isa.movk(31, 1))
    emit(prog, isa.movk(1, 0xFFFF))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))

    raises, rewrites = [], []
    for line, delay, pulse, shadow in BLOCKS:
        name = f'line{line}'
        emit(prog, isa.cmpi(6, 30, 1, 'eq'))

        # a short pulse, prioritized and read, then withdrawn, inside a branch
        # shadow of bank waits or among plain packets
        prog.label(f'{name}_pulse')
        emit(prog, isa.addi(4, 4, 1))
        if shadow:
            emit(prog, isa.addi(4, 4, 1), isa.st(7, 15, 1, size=0))
            emit(prog, isa.b(f'{name}_target'), isa.st(4, 12, 0, size=0))
            emit(prog, isa.addi(5, 5, 1), isa.st(5, 15, 0, size=0))
            emit(prog, isa.addi(6, 6, 1), isa.st(6, 12, 1, size=0))
            emit(prog, isa.addi(7, 7, 1))
            emit(prog, isa.addi(8, 8, 1))  # skipped
        prog.label(f'{name}_target')
        for _ in range(30):
            emit(prog, isa.addi(9, 9, 1))
        raises.append((f'{name}_pulse', line, delay, pulse))
        rewrites.append((f'{name}_target', entry_address(params, line)))

        # the vector line is rewritten by now, and a held request must run it
        emit(prog, isa.cmpi(6, 31, 1, 'eq'))
        for _ in range(10):
            emit(prog, isa.addi(9, 9, 1))
        prog.label(f'{name}_held')
        for _ in range(30):
            emit(prog, isa.addi(9, 9, 1))
        raises.append((f'{name}_held', line, 0, 0))
    emit(prog, isa.cmpi(6, 30, 1, 'eq'))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[label], 1, line, delay, delay, pulse, 0)
                          for label, line, delay, pulse in raises])
    old = itcm_old_arg(old_words)
    rewrite = itcm_rewrite_arg((labels[label], 1, address, line_size)
                               for label, address in rewrites)
    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:16'

    image = prog.image(params['itcm_bytes'])
    ends = [labels[f'line{line}_pulse'] for line, _, _, _ in BLOCKS[1:]] + [labels['stop']]

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        takes = log_events(case_dir, 'I')
        taken = {line for _, line, _ in takes}
        missing = [line for line, _, _, _ in BLOCKS if line not in taken]
        if missing:
            problems.append(f'no entry for lines {missing}')
        ran, commits, written = {}, {}, {}
        for text in (case_dir / 'rtl.log').read_text().splitlines():
            fields = text.split()
            if fields[1] == 'O':
                ran[int(fields[0])] = int(fields[2], 16)
            elif fields[1] == '@':
                commits.setdefault(int(fields[2], 16), int(fields[0]))
            elif fields[1] == 'W':
                written[int(fields[2], 16)] = int(fields[0])
        for (line, _, _, _), end in zip(BLOCKS, ends):
            held = [packet for packet, ident, pc in takes
                    if ident == line and labels[f'line{line}_held'] <= pc < end]
            address = entry_address(params, line)
            new = int.from_bytes(image[address:address + 4], 'little')
            raised = commits.get(labels[f'line{line}_held'])
            if raised is None or written.get(address, raised) >= raised:
                problems.append(f'the write of the vector line of line {line} did not respond '
                                f'before the second request rose')
            if not held:
                problems.append(f'the second request of line {line} was not taken')
            for packet in held:
                if ran.get(packet) != new:
                    problems.append(f'handler of line {line} at packet {packet} ran '
                                    f'{ran.get(packet, 0):08x}, not the new {new:08x}')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, old, rewrite, stream, '+commit_trace', '+ack_check',
                          '+irq_wait_max=3000'])
