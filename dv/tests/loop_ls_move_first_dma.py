from dv.model import isa
from dv.tests.common import Case, counting_handler, emit, enable_interrupts, finish, fixed_stream, \
    fixed_write_windows, flow_problems, irq_script, line_bytes, log_events, placed_loop_setup, \
    program, reserve_spare, spare_in_bank, trace, wait_loop, zero_backedge_arg
COUNT = 20
BODY = 12
SPARE = 0x600      # lines whose first words the DMA rewrites, never run
BEATS = 16         # word beats of each FIXED burst
BURST_CYCLES = 40  # about how long a burst of word beats takes to the ITCM
# (body packet whose commit raises irq 0, pass), about 3 packets before the return
RAISES = ((1, 4), (6, 9), (8, 14))


def build(params):
    prog = program(params)
    labels = prog.labels
    line = line_bytes(params)
    counting_handler(prog, params)
    runs = []
    streams = []

    enable_interrupts(prog, 1)

    # LOOP0 moves LS0 to its own value in its first or second packet in every
    # pass, so the next pass replays a head of 3 or 4 packets. The DMA writes
    # FIXED bursts to a word of the ITCM bank that holds the line of the first
    # packet after the head, from the setup to the exit, so that fetch waits
    # for that bank around every back-edge. A wait after each run lets its
    # stream end before the next one starts. An irq is taken three times
    # in each run. Each run places the setup at another word of its line.
    for move in (0, 1):
        for pad in range(min(4, params['issue_w'])):
            name = f'first_{move}_{pad}'
            loads = [(2, f'{name}_0', f'movk {name} ls')]
            placed_loop_setup(prog, name, 0, f'{name}_{BODY - 1}', COUNT, loads, pad)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.mvc_to('ls0', 2) if k == move else isa.addi(5 + k % 4, 5 + k % 4, 1))
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            wait_loop(prog, 120)
            runs.append(name)
            streams.append((name, move + 3))
    finish(prog)
    reserve_spare(prog, params, SPARE)

    # the spare line of the same bank, counting lines L and L+1 as the two banks
    fixed = []
    for name, rest in streams:
        address = spare_in_bank(SPARE, line, labels[f'{name}_{rest}'])
        bursts = COUNT * BODY // BURST_CYCLES + 1
        fixed.append(fixed_stream(labels[f'{name}_setup'], address, BEATS, bursts))
    script = irq_script(*[(labels[f'{name}_{packet}'], number, 0, 0, 0, 0, 0)
                          for name in runs for packet, number in RAISES])
    checks = []
    pairs = []
    for name in runs:
        setup = labels[f'{name}_setup']
        region = {setup + 4 * index: index for index in range(BODY + 4)}
        edge = (labels[f'{name}_{BODY - 1}'], labels[f'{name}_0'])
        pairs.append(edge)
        checks.append((name, region, edge))

    # The step into the packet that an interrupt returns to is not timed, the
    # back-edge after it is.
    def sim_check(case_dir, result, params):
        problems = []
        windows = [(low, high) for low, high, _ in fixed_write_windows(case_dir)]
        if len(windows) != len(fixed):
            problems.append(f'{len(windows)} of {len(fixed)} FIXED streams ran')
        returns = log_events(case_dir, 'I')
        if len(returns) != len(runs) * len(RAISES):
            problems.append(f'{len(returns)} interrupts taken, expected {len(runs) * len(RAISES)}')
        events = trace(case_dir)
        commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
        for name, region, edge in checks:
            covered = [cycle for (_, before), (cycle, pc) in zip(commits, commits[1:])
                       if (before, pc) == edge
                       and any(low <= cycle <= high for low, high in windows)]
            if not covered:
                problems.append(f'{name}: no back-edge while the DMA wrote')
            slow = flow_problems(events, region, [edge])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=['+itcm_fixed=' + ','.join(fixed), script, zero_backedge_arg(pairs), '+ack_check',
                          '+irq_wait_max=3000', '+commit_trace'])
