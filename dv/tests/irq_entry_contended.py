from dv.model import isa
from dv.tests.common import NMI_LINE, SCRATCH_V, Case, align, emit, finish, irq_script, \
    line_bytes, nops, pin_cycles, program, sim_lines, trace
from dv.tests.irq_entry_timing import IRQ_LINE, entry_address
from dv.tests.loop_ls_move import SHORT

LIMIT = 16        # pin to the handler's first packet in EX1
SIDE_BUFFER = 9   # latest EX1 cycle of the handler without a shadow, ITCM contention included
SPAN = 64         # plain packets in each block, so that one rewrite ends before the next starts
REGIONS = (4, 64)  # fetch lines rewritten from address 0: the first entries, or the whole table
FAR_LINES = 9      # lines between a moved loop start and the move, more than the fetch buffer holds
RAISE_LEAD = 8     # packets from the raise to the move to LS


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

    # A move to LS0 or LS1 exactly 4 packets before its end packet sends F0
    # to a new start that lies in neither buffer, which must not delay the
    # side-buffer read. The distance rule asks for 7 packets, so the model
    # must flag every move. The loop is armed by moves with its start at the move
    # itself, and the new start is the first of FAR_LINES lines of 4-op
    # packets that run in the first pass before the body. The raise comes
    # from one of those packets, so that the level is prioritized from 5
    # cycles before to 7 cycles after the move is in EX1, while the DMA
    # rewrites the first vector lines.
    width = params['issue_w']
    far = [isa.addi(9, 9, 1), isa.nop(), isa.vbcst(SCRATCH_V, 0, 'i32')]
    far.append(isa.addi(11, 11, 1) if params['n_salu'] > 1 else isa.ld(10, 12, 0))
    emit(prog, isa.movk(12, 0x2000))
    moves = []
    for n in (0, 1):
        for delay in range(13):
            name = f'ls_move_{n}_{delay}'
            for reg, label in ((5, f'{name}_far'), (6, f'{name}_move'), (7, f'{name}_end')):
                emit(prog, isa.Ref(lambda address, labels, reg=reg, label=label:
                                   isa.movk(reg, labels[label]), f'movk {label}'))
            emit(prog, isa.movk(8, 2))
            emit(prog, isa.mvc_to(f'ls{n}', 6))
            emit(prog, isa.mvc_to(f'le{n}', 7))
            emit(prog, isa.mvc_to(f'lc{n}', 8))
            align(prog)
            prog.label(f'{name}_far')
            packets = FAR_LINES * width // len(far)
            for k in range(packets):
                prog.label(f'{name}_far_{k}')
                emit(prog, *far)
            prog.label(f'{name}_move')
            emit(prog, isa.mvc_to(f'ls{n}', 5))
            nops(prog, 3)
            prog.label(f'{name}_end')
            emit(prog, isa.nop())
            for _ in range(SPAN // 2):
                emit(prog, isa.addi(3, 3, 1))
            moves.append((f'{name}_far_{packets - RAISE_LEAD}', f'{name}_move', delay))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[name], 1, line, delay, delay, 0, 0)
                          for name, _, line, delay in blocks],
                        *[(labels[name], 1, IRQ_LINE, delay, delay, 0, 0)
                          for name, delay in repeated],
                        *[(labels[trigger], 1, IRQ_LINE, delay, delay, 0, 0)
                          for trigger, _, delay in moves])
    vector = entry_address(params, IRQ_LINE)
    rewrite = '+itcm_rewrite=' + ','.join(
        [f'{labels[name]:x}:1:0:{lines * line_bytes(params):x}' for name, lines, _, _ in blocks]
        + [f'{labels[trigger]:x}:1:0:{REGIONS[0] * line_bytes(params):x}'
           for trigger, _, _ in moves]
        + [f'{labels[f"{name}_{k}"]:x}:1:{vector:x}:{line_bytes(params):x}'
           for name, _ in repeated for k in range(0, 24, 2)])

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        pins = pin_cycles(case_dir)
        windows = [(int(text.split()[11]), int(text.split()[13]))
                   for text in sim_lines(case_dir, 'tb control: ITCM rewrite')]
        problems = []
        raised = len(blocks) + len(repeated) + len(moves)
        if len(windows) != len(blocks) + 12 * len(repeated) + len(moves) or len(pins) != raised:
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

        # The moves to LS must meet prioritization on both sides, counted
        # from the cycle the move would be in EX1 one packet a cycle after
        # the raising packet.
        offsets = []
        for trigger, _, _ in moves:
            cycle = next((at for at, kind, _, pc in events
                          if kind == 'commit' and pc == labels[trigger]), None)
            pin = min((at for which, at in pins if which == IRQ_LINE and cycle is not None
                       and at > cycle), default=None)
            if pin is None:
                problems.append(f'no raise after {trigger}')
            else:
                offsets.append(pin + 2 - cycle - RAISE_LEAD)
        if offsets and (min(offsets) > -3 or max(offsets) < 3):
            problems.append(f'prioritized {min(offsets)} to {max(offsets)} cycles around the '
                            f'moves to LS, expected -3 to 3 at least')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check, flags=[SHORT],
                plusargs=[script, rewrite, '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
