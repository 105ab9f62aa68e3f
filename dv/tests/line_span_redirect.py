from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, SCRATCH_V, address_list, align, const, emit, finish, \
    irq_script, line_bytes, nops, program, trace, vector_entry

LOAD_BASE = 0x4000
VECTOR_BASE = 0x5000
RUN = 8         # spanning packets after each target
TARGET_EX1 = 4  # F0, F1, PA and DC of the target after the commit cycle
REGISTER_EX1 = (4, 5)  # a BR target that is not in the fetch buffer costs a cycle


def build(params):
    prog = program(params)
    ops = params['issue_w']
    vbytes = params['vlen'] // 8
    line = line_bytes(params)

    def wide(ctl=None, size=None, load=None):
        """A packet of size ops (a whole fetch line by default) that needs no unit twice.

        VEXT fills the SLS slot because a delay packet may hold it.
        """
        packet = [isa.addi(3, 3, 1), ctl or isa.nop(), load or isa.vext(24, 14, 3, 2),
                  isa.vbcst(SCRATCH_V, 3, 'i32')]
        if ops == 8:
            packet[1:1] = [isa.addi(4, 4, 1)]
            packet += [isa.vmacs(7, 14, 3, ow=True), isa.vld(12, 20, 0), isa.vld(13, 21, 0)]
        return packet[:size or len(packet)]

    def sizes(shape):
        """Packet sizes of a run: every packet a whole line, or whole and short ones mixed."""
        return [ops if shape == 0 or k % 2 == 0 else ops - 1 - k % 3 for k in range(RUN + 4)]

    # handlers
    vector_entry(prog, params, 1, 'irq_handler')
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(28, 28, 1))
    prog.label('reti')
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.label('exception_handler')
    emit(prog, isa.andi(19, 19, -4))
    prog.label('rete')
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)

    const(prog, 12, LOAD_BASE)
    const(prog, 20, VECTOR_BASE)
    const(prog, 21, VECTOR_BASE + vbytes)
    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    branches = []  # (branch label, target label)
    runs = []      # (first label, end label) of packets that must commit one a cycle

    def run(name, pad, shape, first_ctl=None, count=RUN):
        align(prog)
        nops(prog, pad)
        prog.label(name)
        for k, size in enumerate(sizes(shape)[:count]):
            emit(prog, *wide(first_ctl if k == 0 else None, size))
        prog.label(f'{name}_end')
        runs.append((name, f'{name}_end'))

    # immediate and register branches from spanning packets to spanning targets
    case = 0
    for kind in ('immediate', 'register'):
        for pad in range(1, ops):
            for shape in (0, 1):
                name = f'{kind}_{pad}_{shape}'
                goal = f'{name}_target'
                if kind == 'register':
                    emit(prog, isa.Ref(lambda address, labels, goal=goal:
                                       isa.movk(16, labels[goal]), f'movk {goal}'))
                ctl = isa.b(goal) if kind == 'immediate' else isa.br(16)
                run(name, ops - pad, shape, ctl, 4)
                emit(prog, isa.addi(8, 8, 1))  # skipped
                run(goal, pad, 1 - shape)
                branches.append((name, goal))
                case += 1

    # a counted loop whose start, end and following packets span lines
    edges = []
    for pad in range(1, ops):
        name = f'loop_{pad}'
        align(prog)
        nops(prog, pad)
        emit(prog, isa.loopi(0, name, f'{name}_last', 6))
        nops(prog, 2)
        prog.label(name)
        for k, size in enumerate(sizes(1)[:3]):
            if k == 2:
                prog.label(f'{name}_last')
            emit(prog, *wide(size=size))
        for size in sizes(0)[:RUN]:
            emit(prog, *wide(size=size))
        prog.label(f'{name}_end')
        runs.append((name, f'{name}_end'))
        edges.append((f'{name}_last', name))

    # interrupt returns into spanning runs
    raises = []
    for pad in range(1, ops):
        for delay in range(3):
            name = f'interrupted_{pad}_{delay}'
            run(name, pad, delay % 2, count=RUN + 4)
            raises.append((name, delay + 2))

    # exception returns to a spanning packet that faulted, in the middle of a run
    for pad in range(1, ops):
        name = f'faulted_{pad}'
        emit(prog, isa.movk(19, LOAD_BASE + 2))
        align(prog)
        nops(prog, pad)
        prog.label(name)
        for k in range(RUN):
            load = isa.ld(25, 19, 0) if k == 3 else None
            emit(prog, *wide(load=load))
        prog.label(f'{name}_end')
        runs.append((name, f'{name}_end'))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[name], 1, 0, delay, delay, 0, 0) for name, delay in raises])

    def sim_check(case_dir, result, params):
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        problems = []
        spans = [(labels[first], labels[end]) for first, end in runs]

        def inside(pc):
            return any(low <= pc < high for low, high in spans)

        # redirect to target, then every packet of the run a cycle after the one before
        redirects = {labels[name]: labels[goal] for name, goal in branches}
        register_branches = {labels[name] for name, _ in branches if name.startswith('register')}
        register_targets = {labels[goal] for name, goal in branches
                            if name.startswith('register')}
        register_followers = set()
        redirects.update({labels['reti']: None, labels['rete']: None})
        measured = {'branch': 0, 'reti': 0, 'rete': 0}
        for index, (cycle, pc) in enumerate(commits):
            if pc not in redirects or index + 4 >= len(commits):
                continue
            landed_cycle, landed = commits[index + 4]
            goal = redirects[pc]
            if goal is not None and landed != goal:
                problems.append(f'branch at {pc:08x} landed at {landed:08x}, expected {goal:08x}')
                continue
            if not inside(landed):
                continue
            kind = 'branch' if goal is not None else ('reti' if pc == labels['reti'] else 'rete')
            measured[kind] += 1
            shadow = [at for at, _ in commits[index + 1:index + 4]]
            allowed = REGISTER_EX1 if pc in register_branches else (TARGET_EX1,)
            if pc in register_branches and index + 5 < len(commits):
                # the empty cycle can fall after the target instead of before it
                after_cycle, after = commits[index + 5]
                register_followers.add(after)
                if after_cycle > cycle + max(REGISTER_EX1) + 1:
                    problems.append(f'BR at {pc:08x} committed in cycle {cycle}, the packet after '
                                    f'its target in {after_cycle}')
            if shadow != [cycle + 1, cycle + 2, cycle + 3] or landed_cycle - cycle not in allowed:
                problems.append(f'{kind} at {pc:08x} committed in cycle {cycle}, shadow and target '
                                f'{landed:08x} in {shadow + [landed_cycle]}')
        for kind, count in measured.items():
            if count == 0:
                problems.append(f'no {kind} landed in a spanning run')

        # runs
        for index in range(1, len(commits)):
            (before, previous), (cycle, pc) = commits[index - 1], commits[index]
            if pc in register_targets | register_followers and cycle - before <= 2:
                continue
            if inside(pc) and inside(previous) and pc > previous and cycle != before + 1:
                problems.append(f'{pc:08x} committed {cycle - before} cycles after {previous:08x}')
        return problems[:20]

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, address_list('zero_backedge', *[(labels[end], labels[start])
                                                                   for end, start in edges]),
                          '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
