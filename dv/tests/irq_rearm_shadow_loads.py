from dv.model import isa
from dv.tests.common import EXC_ENTRY, NMI_LINE, Case, axi_access_problems, bank_layout, const, \
    emit, expect_words, fault_log_check, finish, fixed_write_windows, irq_counter, irq_script, \
    label_address, line_bytes, nmi_counter, nops, pin_cycles, program, retrying_code, trace, \
    wait_loop

LOG = 0x8000
RESULTS = 0xC000
DATA = 0x4000
HANDLERS = 0x800
FAR = 0x3000     # targets, past the lines that fetch holds after the re-arm
LIMIT = 16
RETURN_EX1 = 4
BANK = 5
MISALIGNED = 3
IRQ_LINE = 0
PAD = 9          # NOPs between clearing the cause and the RETE
OFFSETS = range(-8, 3)
WAIT = 60
STREAM_ROWS = {'word': 6, 'half': 7}
STREAM_SIZES = {'word': 2, 'half': 1}
BASE = 7         # r7 to r11 point to rows 0 to 4 of the bank

# Scalar memory ops of the RETE packet, of RETE's delay packets 1 and 2 and of
# the branch's delay packets 1 and 2 (L load, S store, - none). Each position has a
# row of its own in the streamed bank, and a load of row k writes r(k + 1).
KINDS = {
    'loads': ('-', 'LL', 'LL'),
    'stores': ('-', 'SS', 'SS'),
    'mixed': ('-', 'LS', 'SL'),
    'rete_load': ('L', 'LL', 'LL'),
    'rete_load_mixed': ('L', 'SL', 'LS'),
}
ITERATIONS = [(line, dma, offset) for line in ('nmi', 'irq0') for dma in ('idle', 'word', 'half')
              for offset in OFFSETS]


def access(kind, row, base):
    return isa.ld(1 + row, base, 0) if kind == 'L' else isa.st(28, base, 0)


def bursts(params, size):
    """FIXED bursts of 16 beats that last from the branch to the landing of one return. A beat
    that writes part of a bank word takes about two cycles, so such runs get half as many."""
    return 6 if 8 << size == params['dtcm_bank_w'] else 3


def row_ops(kind):
    """{row: L or S} of every scalar memory op that one return of kind runs."""
    rete, delay, owed = KINDS[kind]
    return {row: op for row, op in enumerate(rete + delay + owed) if op != '-'}


def build(params):
    prog = program(params)
    line = line_bytes(params)
    width, row_bytes = bank_layout(params)
    bank = DATA + BANK * width

    # VECTORS AND HANDLERS
    nmi_counter(prog)
    irq_counter(prog, params, IRQ_LINE)
    here = prog.addr
    prog.at(EXC_ENTRY * line)
    emit(prog, isa.br(30))
    nops(prog, 3)
    for index, (kind, (rete, delay, _)) in enumerate(KINDS.items()):
        prog.at(HANDLERS + 0x80 * index)
        retrying_code(prog, kind, rete_ops=[access(rete, 0, BASE)] if rete != '-' else [],
                      rete_delay=[[access(delay[0], 1, BASE + 1)], [access(delay[1], 2, BASE + 2)]],
                      pad=PAD)
    prog.at(here)

    # SETUP
    const(prog, 18, LOG)
    const(prog, 19, RESULTS)
    initial = {}
    for row in range(5):
        const(prog, BASE + row, bank + row * row_bytes)
        initial[row] = 0x5A5A0000 + 0x111 * (row + 1)
        prog.data(bank + row * row_bytes, [initial[row]], width=4)
    emit(prog, isa.movk(1, 1 << IRQ_LINE))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('csr', 1))

    # RETURNS
    # A B whose delay packet 1 (EBD 3) or 2 (EBD 2) misaligns its access and
    # faults. Each block runs once per iteration, with the raise and the DMA
    # of that iteration.
    blocks = []
    for kind, (_, _, owed) in KINDS.items():
        for ebd in (3, 2):
            block = f'{kind}_ebd{ebd}'
            fault = 4 - ebd
            blocks.append((block, kind, ebd))
            label_address(prog, 30, f'{kind}_handler')
            emit(prog, isa.movk(28, len(ITERATIONS)))
            prog.label(f'{block}_top')
            emit(prog, isa.movk(12, bank + (2 + fault) * row_bytes + 2))
            prog.label(f'{block}_branch')
            emit(prog, isa.b(f'{block}_target'))
            for position in (1, 2):
                row = 2 + position
                prog.label(f'{block}_delay{position}')
                if position == fault:
                    prog.label(f'{block}_fault')
                emit(prog, access(owed[position - 1], row, 12 if position == fault else BASE + row))
            prog.label(f'{block}_delay3')
            emit(prog, isa.addi(13, 13, 1))
            emit(prog, isa.addi(14, 14, 1))  # skipped
            prog.label(f'{block}_back')
            for row, op in sorted(row_ops(kind).items()):
                if op == 'L':
                    emit(prog, isa.st(1 + row, 19, 1, pi=True))
            wait_loop(prog, WAIT)
            emit(prog, isa.addi(28, 28, -1))
            emit(prog, isa.cmpi(1, 28, 0, 'gt'))
            emit(prog, isa.b(f'{block}_top', g=('p', 1)))
            nops(prog, 3)
    finish(prog)

    prog.at(FAR)
    for block, _, _ in blocks:
        prog.label(f'{block}_target')
        emit(prog, isa.addi(15, 15, 1))
        emit(prog, isa.b(f'{block}_back'))
        nops(prog, 3)
        prog.at(prog.addr + 0x40)

    # SCRIPTS
    # The pin is first high offset cycles after the RETE commits, counted from
    # the commit of the clearing packet, PAD + 2 cycles ahead of the RETE.
    labels = prog.labels
    cases = []
    raises = []
    fixed = []
    seen = dict.fromkeys(KINDS, 0)
    for block, kind, ebd in blocks:
        for count, (pin, dma, offset) in enumerate(ITERATIONS, 1):
            seen[kind] += 1
            delay = offset + PAD + 1
            raises.append((labels[f'{kind}_clear'], seen[kind],
                           NMI_LINE if pin == 'nmi' else IRQ_LINE, delay, delay, 0, 0))
            if dma != 'idle':
                stream = bank + STREAM_ROWS[dma] * row_bytes
                size = STREAM_SIZES[dma]
                fixed.append(f'{labels[f"{block}_branch"]:x}:{count}:{stream:x}:16:'
                             f'{bursts(params, size)}:{size}')
            cases.append((block, kind, ebd, pin, dma, offset))

    # RESULTS
    expected_log = [(block, MISALIGNED, ebd) for block, _, ebd in blocks for _ in ITERATIONS]
    memory = dict(initial)
    loaded = []
    for block, kind, ebd in blocks:
        for count in range(len(ITERATIONS)):
            values = {}
            for row, op in sorted(row_ops(kind).items()):
                if op == 'S':
                    memory[row] = len(ITERATIONS) - count
                else:
                    values[row] = memory[row]
            loaded += [values[row] for row in sorted(values)]
    log_check = fault_log_check(prog, LOG, expected_log)

    def check(dtcm, params):
        return log_check(dtcm, params) + expect_words(dtcm, RESULTS, loaded, 'loaded values')

    def sim_check(case_dir, result, params):
        return shadow_problems(case_dir, prog, params, cases)

    return Case(prog, interrupts=True, check=check, sim_check=sim_check, max_cycles=400000,
                plusargs=[irq_script(*raises), '+dtcm_fixed=' + ','.join(fixed), '+commit_trace',
                          '+ack_check', '+irq_wait_max=3000'])


def shadow_problems(case_dir, prog, params, cases):
    labels = prog.labels
    line = line_bytes(params)
    events = trace(case_dir)
    pins = pin_cycles(case_dir)
    windows = fixed_write_windows(case_dir, 'DTCM')
    problems = axi_access_problems(case_dir)
    if len(pins) != len(cases):
        problems.append(f'{len(pins)} raises for {len(cases)} returns')
    if len(windows) != sum(dma != 'idle' for *_, dma, _ in cases):
        problems.append(f'{len(windows)} runs of FIXED DTCM writes for '
                        f'{sum(dma != "idle" for *_, dma, _ in cases)} returns under DMA')

    def after(index, kind=None, pc=None):
        for at in range(index + 1, len(events)):
            if (kind is None or events[at][1] == kind) and (pc is None or events[at][3] == pc):
                return at
        return None

    late = []
    order = []
    slow = []
    worst = {}
    at_target = set()
    cursor = -1
    stream = iter(windows)
    for number, (block, kind, ebd, pin, dma, offset) in enumerate(cases):
        variant = f'{block}_{pin}_{dma}'
        name = f'{variant} offset {offset}'
        branch = labels[f'{block}_branch']
        fault = labels[f'{block}_fault']
        retry = after(cursor, 'exception', fault)
        if retry is None or number >= len(pins):
            problems.append(f'{name}: no fault or no raise')
            break
        start = next((events[index][0] for index in range(retry - 1, -1, -1)
                      if events[index][1] == 'commit' and events[index][3] == branch), 0)
        clear = after(retry, 'commit', labels[f'{kind}_clear'])
        rete = after(clear, 'commit', labels[f'{kind}_return']) if clear is not None else None
        if rete is None:
            problems.append(f'{name}: the handler did not return')
            break

        # RETE, its delay packets, the faulting packet and the owed ones
        words = 1 + (KINDS[kind][0] != '-')
        delay = [labels[f'{kind}_return'] + 4 * (words + k) for k in range(3)]
        owed = [labels[f'{block}_delay{position}'] for position in range(5 - ebd, 4)]
        target = labels[f'{block}_target']
        shadow = [index for index in range(rete + 1, len(events))
                  if events[index][1] == 'commit' and events[index][3] >= HANDLERS][:3 + ebd + 1]
        found = [events[index][3] for index in shadow]
        wanted = delay + [fault] + owed + [target]
        if found != wanted or any(events[index][1] != 'commit'
                                  for index in range(rete + 1, shadow[ebd + 2])):
            order.append(f'{name}: {[hex(pc) for pc in found]} after the RETE, expected '
                         f'{[hex(pc) for pc in wanted]}')
            cursor = rete
            continue
        cycle = events[rete][0]
        entered = events[shadow[3]][0]
        due = max(cycle + RETURN_EX1, events[shadow[2]][0] + 1)
        if entered != due:
            late.append((entered - cycle, due - cycle, f'{name}, RETE in cycle {cycle}'))
        landed = events[shadow[-1]][0]

        # entry
        line_number, raised = pins[number]
        source = NMI_LINE if pin == 'nmi' else IRQ_LINE
        take = next((index for index in range(retry, len(events))
                     if events[index][1] == 'take' and events[index][0] >= raised), None)
        handler = after(take, 'commit') if take is not None else None
        if line_number != source or handler is None or events[take][2] != source:
            problems.append(f'{name}: line {line_number} raised, expected {source}, or not taken')
            break
        entry_pc = 0 if pin == 'nmi' else (IRQ_LINE + 1) * line
        if events[handler][3] != entry_pc:
            problems.append(f'{name}: handler ran from {events[handler][3]:08x}, '
                            f'expected {entry_pc:08x}')
        planned = events[clear][0] + PAD + 2
        if raised - planned != offset:
            problems.append(f'{name}: raised {raised - planned} cycles from the RETE, '
                            f'planned {offset}')
        # GIE is clear in the handler, so an irq is counted from the cycle
        # after the RETE commits.
        begin = raised if pin == 'nmi' else max(raised, cycle + 1)
        entry = events[handler][0] - begin
        before = events[take][3]
        if before == target:
            at_target.add(variant)
        if entry > worst.get(variant, (-1,))[0]:
            worst[variant] = (entry, offset, before, entered - cycle, raised, cycle,
                              events[handler][0])
        if entry > LIMIT:
            slow.append((entry, name))

        # DMA
        if dma != 'idle':
            window = next(stream, None)
            if window is None or window[0] > cycle or window[1] < landed:
                problems.append(f'{name}: the FIXED writes {window} do not span the RETE in '
                                f'cycle {cycle} to the target in cycle {landed}')
        elif any(low <= landed and high >= start for low, high, _ in windows):
            problems.append(f'{name}: FIXED writes ran between cycles {start} and {landed}')
        cursor = max(handler, shadow[-1])

    # REPORT
    variants = sorted(worst)
    report = [f'{variant}: worst entry {entry} cycles at offset {offset} (pin {raised}, RETE '
              f'{rete}, handler {reached}), taken before {before:08x}, RETE target at +{ex1}'
              for variant, (entry, offset, before, ex1, raised, rete, reached) in
              ((variant, worst[variant]) for variant in variants)]
    (case_dir / 'entries.txt').write_text('\n'.join(report) + '\n')
    print(f'irq_rearm_shadow_loads {case_dir.parent.parent.name}: worst entry in cycles '
          '(nmi idle word half, irq0 idle word half)', flush=True)
    for block in dict.fromkeys(case[0] for case in cases):
        figures = [worst.get(f'{block}_{pin}_{dma}', ('-',))[0]
                   for pin in ('nmi', 'irq0') for dma in ('idle', 'word', 'half')]
        print(f'  {block:22} ' + ' '.join(f'{figure:>3}' for figure in figures), flush=True)

    summary = []
    if slow:
        entry, name = max(slow)
        over = sorted({name.split(' offset')[0] for _, name in slow})
        summary.append(f'interrupt entry took up to {entry} cycles ({name}), limit {LIMIT}, '
                       f'in {len(slow)} of {len(cases)} returns and {len(over)} of '
                       f'{len(variants)} variants')
    if late:
        first = late[0]
        summary.append(f'RETE target entered EX1 {first[0]} cycles after the RETE where '
                       f'{first[1]} are due ({first[2]}), in {len(late)} of {len(cases)} returns, '
                       f'up to {max(entered for entered, _, _ in late)}')
    missed = [variant for variant in variants if variant not in at_target]
    if missed:
        summary.append(f'no entry taken at the re-armed target in {len(missed)} variants, '
                       f'first {missed[0]}')
    return summary + order[:3] + problems
