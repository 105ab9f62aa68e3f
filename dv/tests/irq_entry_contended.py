from dv.model import isa
from dv.tests.common import NMI_LINE, Case, emit, finish, irq_script, line_bytes, nops, \
    pin_cycles, program, sim_lines, trace
from dv.tests.irq_entry_timing import IRQ_LINE, entry_address

LIMIT = 16        # pin to the handler's first packet in EX1
SIDE_BUFFER = 9   # latest EX1 cycle of the handler without a shadow, ITCM contention included
SPAN = 64         # plain packets in each block, so that one rewrite ends before the next starts
REGIONS = (4, 64)  # fetch lines rewritten from address 0: the first entries, or the whole table


def build(params):
    prog = program(params)

    here = prog.addr
    for line, ret in ((NMI_LINE, isa.retn), (IRQ_LINE, isa.reti)):
        prog.at(entry_address(params, line))
        emit(prog, isa.addi(20 if line == IRQ_LINE else 21, 20 if line == IRQ_LINE else 21, 1))
        emit(prog, ret())
        nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, 1 << IRQ_LINE))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))

    # The DMA rewrites the vector table with its own contents, starting at the
    # commit that also raises the line a few cycles later.
    blocks = []
    for lines in REGIONS:
        for line in (IRQ_LINE, NMI_LINE):
            for delay in range(0, 8, 2):
                name = f'block_{lines}_{line}_{delay}'
                prog.label(name)
                for _ in range(SPAN + 2 * lines):
                    emit(prog, isa.addi(3, 3, 1))
                prog.label(f'{name}_end')
                blocks.append((name, lines, line, delay))
    # the DMA writes the vector line of irq 2 again at each of the first packets
    repeated = []
    for delay in range(0, 8, 2):
        name = f'repeated_{delay}'
        prog.label(name)
        for k in range(SPAN):
            prog.label(f'{name}_{k}')
            emit(prog, isa.addi(3, 3, 1))
        prog.label(f'{name}_end')
        repeated.append((name, delay))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[name], 1, line, delay, delay, 0, 0)
                          for name, _, line, delay in blocks],
                        *[(labels[name], 1, IRQ_LINE, delay, delay, 0, 0)
                          for name, delay in repeated])
    vector = entry_address(params, IRQ_LINE)
    rewrite = '+itcm_rewrite=' + ','.join(
        [f'{labels[name]:x}:1:0:{lines * line_bytes(params):x}' for name, lines, _, _ in blocks]
        + [f'{labels[f"{name}_{k}"]:x}:1:{vector:x}:{line_bytes(params):x}'
           for name, _ in repeated for k in range(0, 24, 2)])

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        pins = pin_cycles(case_dir)
        windows = [(int(text.split()[11]), int(text.split()[13]))
                   for text in sim_lines(case_dir, 'tb control: ITCM rewrite')]
        problems = []
        raised = len(blocks) + len(repeated)
        if len(windows) != len(blocks) + 12 * len(repeated) or len(pins) != raised:
            problems.append(f'{len(windows)} rewrites and {len(pins)} raises for {raised} blocks')
        contended = 0
        for index, (cycle, kind, line, resume) in enumerate(events):
            if kind != 'take':
                continue
            pin = max((at for which, at in pins if which == line and at <= cycle), default=None)
            first = next(((at, pc) for at, what, _, pc in events[index + 1:] if what == 'commit'),
                         None)
            if pin is None or first is None or first[1] != entry_address(params, line):
                problems.append(f'line {line} taken at cycle {cycle}: pin {pin}, next {first}')
                continue
            during = any(low <= pin + 2 <= high for low, high in windows)
            contended += during
            for limit, what in ((LIMIT, 'the interface limit'), (SIDE_BUFFER, 'the side buffer')):
                if first[0] - pin > limit:
                    problems.append(f'line {line} raised at cycle {pin}, before {resume:08x}, '
                                    f'{"during" if during else "outside"} an ITCM rewrite: the '
                                    f'handler entered EX1 after {first[0] - pin} cycles, '
                                    f'{what} is {limit}')
        if contended == 0:
            problems.append('no entry met an ITCM rewrite')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, rewrite, '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
