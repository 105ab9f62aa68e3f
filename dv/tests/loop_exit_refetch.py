from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, finish, irq_script, nops, \
    program, sim_lines, trace, vector_entry

# body packets, count, and the passes that start a rewrite, far enough apart
# that one rewrite ends before the next starts
REWRITTEN = [(4, 20, (2, 6, 10, 14, 17)), (4, 20, (3, 7, 11, 15, 18)), (3, 24, (2, 7, 12, 17, 20)),
             (2, 30, (3, 10, 17, 23)), (6, 14, (2, 5, 8, 11, 13))]
INTERRUPTED = [(3, 6, 0), (3, 6, 2), (5, 4, 1), (2, 12, 3), (1, 24, 0)]  # body, count, raise delay
# one return a few passes before the end: body packets, count, the commit of the start that raises
RETURNED = [(body, 12, at) for body in (1, 2, 3) for at in range(12 - 8 // body, 12)]


def exit_packet(prog, exits, name, size):
    """The packet after the end packet, then one more."""
    prog.label(f'{name}_exit')
    emit(prog, *[isa.addi(3, 3, 1), isa.nop(), isa.vbcst(15, 3, 'i32'),
                 isa.vext(24, 14, 3, 2)][:min(size, 4)])
    emit(prog, isa.addi(4, 4, 1))
    exits.append((f'{name}_end', f'{name}_exit'))


def counted_loop(prog, name, body, count, pad=0):
    align(prog)
    nops(prog, pad)
    emit(prog, isa.loopi(0, name, f'{name}_end', count))
    nops(prog, 2)
    prog.label(name)
    for k in range(body):
        if k == body - 1:
            prog.label(f'{name}_end')
        emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))


def exit_problems(events, labels, exits):
    """Exits that took a cycle, and the exits measured."""
    commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
    problems, measured = [], set()
    for end, exit_name in exits:
        at_end, at_exit = labels[end], labels[exit_name]
        for index in range(1, len(commits)):
            (before, previous), (cycle, pc) = commits[index - 1], commits[index]
            if pc != at_exit or previous != at_end:
                continue
            if any(kind != 'commit' and before <= at <= cycle for at, kind, _, _ in events):
                continue
            measured.add(exit_name)
            if cycle != before + 1:
                problems.append(f'loop exit {previous:08x} to {pc:08x} took {cycle - before - 1} '
                                f'cycles at cycle {cycle}')
    return problems, measured


def build(params):
    prog = program(params)
    exits = []
    edges = []
    rewrites = []
    raises = []
    late = []

    # The handler runs its own LOOP0, so the interrupted body is not in the
    # loop buffer after the return.
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.mvc_from(20, 'lc0'))
    emit(prog, isa.mvc_from(21, 'ls0'))
    emit(prog, isa.mvc_from(22, 'le0'))
    counted_loop(prog, 'handler', 2, 3)
    emit(prog, isa.mvc_to('lc0', 20))
    emit(prog, isa.mvc_to('ls0', 21))
    emit(prog, isa.mvc_to('le0', 22))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # The DMA rewrites the body several times while the loop runs. The write
    # leaves the loop buffer as it is, so these back-edges and exits take no
    # cycle either.
    for index, (body, count, passes) in enumerate(REWRITTEN):
        name = f'rewritten{index}'
        counted_loop(prog, name, body, count)
        edges.append((f'{name}_end', name))
        exit_packet(prog, exits, name, 1 + index % 4)
        rewrites += [(name, at) for at in passes]

    # an irq in every pass, its handler using LOOP0
    for index, (body, count, delay) in enumerate(INTERRUPTED):
        name = f'interrupted{index}'
        counted_loop(prog, name, body, count, pad=index % 3)
        edges.append((f'{name}_end', name))
        exit_packet(prog, exits, name, 2 + index % 3)
        raises.append((name, delay))
    # one irq late in the loop, so that the return leaves a few passes whose
    # back-edges are followed by fetch before the exit
    for index, (body, count, at) in enumerate(RETURNED):
        name = f'returned{index}'
        counted_loop(prog, name, body, count, pad=index % 4)
        edges.append((f'{name}_end', name))
        exit_packet(prog, exits, name, 1 + index % 4)
        late.append((name, at))
    finish(prog)

    labels = prog.labels

    def span(name):
        low = labels[name] // 16 * 16
        return low, (labels[f'{name}_end'] + 4 - low + 15) // 16 * 16

    rewrite = '+itcm_rewrite=' + ','.join(
        f'{labels[name]:x}:{at}:{span(name)[0]:x}:{span(name)[1]:x}' for name, at in rewrites)
    script = irq_script(*[(labels[name], 0, 0, delay, delay, 0, 0) for name, delay in raises],
                        *[(labels[name], at, 0, 0, 0, 0, 0) for name, at in late])

    def sim_check(case_dir, result, params):
        windows = []
        for text in sim_lines(case_dir, 'tb control: ITCM rewrite'):
            fields = text.split()
            windows.append((int(fields[11]), int(fields[13])))
        problems = []
        if len(windows) != len(rewrites):
            problems.append(f'{len(windows)} of {len(rewrites)} ITCM rewrites ran')
        for (low, high), (next_low, _) in zip(windows, windows[1:]):
            if next_low <= high:
                problems.append(f'ITCM rewrites overlap at cycle {next_low}')
        events = trace(case_dir)
        found, measured = exit_problems(events, labels, exits)
        problems += found
        pairs = {(labels[end], labels[start]) for end, start in edges}
        found, seen = backedge_problems(events, pairs)
        problems += found
        problems += [f'back-edge {end} to {start} never taken' for end, start in edges
                     if start.startswith(('returned', 'rewritten'))
                     and (labels[end], labels[start]) not in seen]
        for group in ('rewritten', 'interrupted', 'returned'):
            if not any(name.startswith(group) for name in measured):
                problems.append(f'no {group} loop exit was measured')
        returns = [pc for _, kind, _, pc in trace(case_dir) if kind == 'take']
        for name, _ in raises:
            inside = [pc for pc in returns if labels[name] <= pc <= labels[f'{name}_end']]
            if len(inside) < 2:
                problems.append(f'{len(inside)} returns into {name}, expected two or more')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[rewrite, script, '+commit_trace', '+ack_check',
                          '+irq_wait_max=3000'])
