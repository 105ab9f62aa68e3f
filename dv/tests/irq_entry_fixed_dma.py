from dv.model import isa
from dv.tests.common import NMI_LINE, Case, emit, finish, fixed_write_windows, irq_script, \
    line_bytes, nops, pin_cycles, program, trace
from dv.tests.irq_entry_timing import IRQ_LINE, entry_address

FAR_LINE = 5      # its vector packet branches to a handler elsewhere
HANDLER = 0x800
LIMIT = 16        # pin to the handler's first packet in EX1 (interface, Interrupts)
BRANCH_EX1 = 4    # a B target enters EX1 4 cycles after the B commits (architecture, Commit)
# Fetch and DMA alternate on an ITCM bank, so the target fetch loses one turn
# to a full beat, or a merge cycle, a DMA turn and its merge cycle to partial
# beats, as a scalar access does on a DTCM bank (interface, Where requests meet).
LOST_TURN = {4: 1, 2: 3, 0: 3}
BEATS = 16        # longest FIXED burst
BURSTS = 6        # half as many for narrow beats, which hold their bank two cycles each
SPAN = 160        # plain packets in each block, longer than the writes and the entry
DELAYS = range(0, 24, 4)


def bursts(size):
    return BURSTS if size == 4 else BURSTS // 2


def build(params):
    prog = program(params)
    line = line_bytes(params)

    # vector packets: a plain packet for irq 2 and the NMI, a B for line 5
    here = prog.addr
    for which, ret, reg in ((NMI_LINE, isa.retn, 21), (IRQ_LINE, isa.reti, 20)):
        prog.at(entry_address(params, which))
        emit(prog, isa.addi(reg, reg, 1))
        emit(prog, ret())
        nops(prog, 3)
    prog.at(entry_address(params, FAR_LINE))
    emit(prog, isa.b('far_handler'))
    for _ in range(3):
        emit(prog, isa.addi(22, 22, 1))
    prog.at(HANDLER)
    prog.label('far_handler')
    emit(prog, isa.addi(23, 23, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, (1 << IRQ_LINE) | (1 << FAR_LINE)))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))

    # Each block starts the writes at its first commit and raises the line a
    # few cycles later, so that the request is pending while they run.
    # Narrow beats are partial writes, so each leaves a merge cycle on its bank.
    targets = []  # (line raised, ITCM address written, log2 of the beat bytes)
    for which in (IRQ_LINE, NMI_LINE):
        for beat in range(0, line, 16):
            targets.append((which, entry_address(params, which) + beat, 4))
    targets += [(IRQ_LINE, entry_address(params, IRQ_LINE), 0),
                (IRQ_LINE, entry_address(params, IRQ_LINE) + 4, 2),
                (FAR_LINE, HANDLER, 4), (FAR_LINE, HANDLER, 0)]
    blocks = []
    for which, address, size in targets:
        for delay in DELAYS:
            name = f'block_{which}_{address:x}_{size}_{delay}'
            prog.label(name)
            for _ in range(SPAN):
                emit(prog, isa.addi(3, 3, 1))
            blocks.append((name, which, address, size, delay))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[name], 1, which, delay, delay, 0, 0)
                          for name, which, _, _, delay in blocks])
    fixed = '+itcm_fixed=' + ','.join(
        f'{labels[name]:x}:1:{address:x}:{BEATS}:{bursts(size)}:{size}'
        for name, _, address, size, _ in blocks)

    def sim_check(case_dir, result, params):
        problems = []
        windows = fixed_write_windows(case_dir)
        if len(windows) != len(blocks):
            problems.append(f'{len(windows)} FIXED write runs for {len(blocks)} blocks')
        for (low, high, beats), (_, _, _, size, _) in zip(windows, blocks):
            if beats != BEATS * bursts(size):
                problems.append(f'FIXED writes in cycles {low} to {high} wrote {beats} beats')
        events = trace(case_dir)
        pins = pin_cycles(case_dir)
        if len(pins) != len(blocks):
            problems.append(f'{len(pins)} raises for {len(blocks)} blocks')
        handler = labels['far_handler']
        for index, (cycle, kind, which, resume) in enumerate(events):
            if kind != 'take':
                continue
            pin = max((at for line_id, at in pins if line_id == which and at <= cycle),
                      default=None)
            commits = [(at, pc) for at, what, _, pc in events[index + 1:index + 12]
                       if what == 'commit']
            if pin is None or not commits or commits[0][1] != entry_address(params, which):
                problems.append(f'line {which} taken at cycle {cycle}: pin {pin}, '
                                f'next {commits[:1]}')
                continue
            during = [w for w in windows if w[0] <= pin + 2 <= w[1]]
            if not during:
                problems.append(f'line {which} raised at cycle {pin} outside the FIXED writes')
            latency = commits[0][0] - pin
            if latency > LIMIT:
                problems.append(f'line {which} raised at cycle {pin}, before {resume:08x}: the '
                                f'handler entered EX1 after {latency} cycles, the limit is {LIMIT}')
            if which == FAR_LINE:
                landed = [at for at, pc in commits if pc == handler]
                size = next((size for name, _, _, size, _ in blocks
                             if labels[name] <= resume < labels[name] + 4 * SPAN), 4)
                bound = commits[0][0] + BRANCH_EX1 + LOST_TURN[size]
                if len(commits) < 5 or commits[4][1] != handler or not landed:
                    problems.append(f'line {which} at cycle {cycle}: the vector B did not land '
                                    f'on {handler:08x}')
                elif landed[0] > bound:
                    problems.append(f'line {which} at cycle {cycle}: the vector B committed in '
                                    f'{commits[0][0]} and its target in {landed[0]}, bound {bound}')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, fixed, '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
