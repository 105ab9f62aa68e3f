from dv.model import isa
from dv.tests.common import NMI_LINE, Case, const, emit, finish, irq_script, line_bytes, nops, \
    pin_cycles, program, trace

IRQ_LINE = 2
BANK = 5
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
STRIDED_BASE = 0x8000
SYNCHRONIZER = 2  # cycles from the pin to the prioritized request
FRONT_END = 4     # F0, F1, PA and DC of the vector line, ahead of EX1


def entry_address(params, line):
    return (0 if line == NMI_LINE else line + 1) * line_bytes(params)


def build(params):
    prog = program(params)
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    size = 0 if params['vlen'] == 128 else 2
    depth = params['vq_depth']

    # Both handlers start with a plain packet, which commits in its first
    # cycle in EX1, so its commit cycle is its EX1 cycle.
    here = prog.addr
    for line, ret in ((NMI_LINE, isa.retn), (IRQ_LINE, isa.reti)):
        prog.at(entry_address(params, line))
        emit(prog, isa.addi(20 if line == IRQ_LINE else 21, 20 if line == IRQ_LINE else 21, 1))
        emit(prog, ret())
        nops(prog, 3)
    prog.at(here)

    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    const(prog, 12, LOAD_BASE + BANK * width)
    const(prog, 15, LOAD_BASE + BANK * width + row)
    emit(prog, isa.movk(1, 1 << IRQ_LINE))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))

    raises = []
    branches = []

    # no shadow
    for line in (IRQ_LINE, NMI_LINE):
        for delay in range(4):
            name = f'plain_{line}_{delay}'
            prog.label(name)
            for _ in range(16):
                emit(prog, isa.addi(3, 3, 1))
            raises.append((name, 1, line, delay))

    # after a B or a BR, with and without scalar bank waits in the shadow
    for kind in ('immediate', 'register'):
        for waits in (False, True):
            for delay in range(6):
                name = f'{kind}_{int(waits)}_{delay}'
                target = f'{name}_target'
                prog.label(f'{name}_raise')
                emit(prog, isa.Ref(lambda address, labels, target=target:
                                   isa.movk(16, labels[target]), f'movk {target}'))
                emit(prog, isa.addi(4, 4, 1))
                emit(prog, isa.addi(4, 4, 1))
                prog.label(name)
                loads = [isa.ld(24, 12, 0), isa.ld(25, 15, 0), isa.ld(26, 12, 0)] if waits else []
                emit(prog, isa.b(target) if kind == 'immediate' else isa.br(16), *loads[:1])
                emit(prog, isa.addi(5, 5, 1), *loads[1:2])
                emit(prog, isa.addi(6, 6, 1), *loads[2:])
                emit(prog, isa.addi(7, 7, 1))
                emit(prog, isa.addi(8, 8, 1))  # skipped
                prog.label(target)
                for _ in range(12):
                    emit(prog, isa.addi(9, 9, 1))
                raises.append((f'{name}_raise', 1, IRQ_LINE, delay))
                branches.append(name)

    # inside a packet held by SYNC, then by a full queue
    for line in (IRQ_LINE, NMI_LINE):
        for delay in range(0, 12, 3):
            name = f'sync_{line}_{delay}'
            for k in range(3):
                emit(prog, isa.vlds(1 + k, 10, 11, size))
            prog.label(f'{name}_raise')
            emit(prog, isa.addi(13, 13, 1))
            prog.label(name)
            emit(prog, isa.sync(0xE))
            nops(prog, 4)
            raises.append((f'{name}_raise', 1, line, delay))
        for delay in range(0, 12, 3):
            name = f'full_{line}_{delay}'
            prog.label(f'{name}_raise')
            for k in range(depth + 3):
                emit(prog, isa.vlds(1 + k % 3, 10, 11, size))
            emit(prog, isa.sync(0xE))
            nops(prog, 4)
            raises.append((f'{name}_raise', 1, line, 40 + delay))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[pc], count, line, delay, delay, 0, 0)
                          for pc, count, line, delay in raises])
    branch_pcs = {labels[name] for name in branches}
    handlers = {entry_address(params, line) for line in (IRQ_LINE, NMI_LINE)}

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        pins = pin_cycles(case_dir)
        problems = []
        if len(pins) != len(raises):
            problems.append(f'{len(pins)} of {len(raises)} scripted raises ran')

        # delay packets, by the cycle of their branch
        owner = {}
        pending = []
        for cycle, kind, _, pc in events:
            if kind != 'commit':
                continue
            if pending:
                owner[cycle] = pending.pop(0)
            if pc in branch_pcs:
                pending = [cycle] * 3
        entries = 0
        for index, (cycle, kind, line, resume) in enumerate(events):
            if kind != 'take':
                continue
            entries += 1
            pin = max((at for which, at in pins if which == line and at <= cycle), default=None)
            if pin is None:
                problems.append(f'take of line {line} at cycle {cycle} with no raise before it')
                continue
            program_commits = [at for at, what, _, pc in events[:index]
                               if what == 'commit' and at >= pin + SYNCHRONIZER
                               and pc not in handlers]
            for at in program_commits:
                if owner.get(at, cycle) > pin + SYNCHRONIZER - 1:
                    problems.append(f'line {line} raised at cycle {pin}: a packet outside a branch '
                                    f'shadow committed in cycle {at}, after the request was '
                                    'prioritized')
            last = max(program_commits, default=pin)
            expected = [max(pin + SYNCHRONIZER + FRONT_END, last + 2)]
            # after a BR shadow the empty EX1 cycle is no boundary
            if any(labels[name] == pc for name in branches if name.startswith('register')
                   for at, what, _, pc in events[:index] if what == 'commit' and at >= pin - 4):
                expected.append(max(pin + SYNCHRONIZER + FRONT_END, last + 3))
            first = next(((at, pc) for at, what, _, pc in events[index + 1:] if what == 'commit'),
                         None)
            if first is None or first[1] != entry_address(params, line):
                problems.append(f'line {line} taken at cycle {cycle}: the next commit is {first}')
                continue
            if first[0] not in expected:
                problems.append(f'line {line} raised at cycle {pin}, before {resume:08x}: the '
                                f'handler entered EX1 after {first[0] - pin} cycles, expected '
                                f'{" or ".join(str(at - pin) for at in expected)}')
        if entries != len(raises):
            problems.append(f'{entries} entries for {len(raises)} raises')
        return problems

    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:16'
    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, stream, '+commit_trace', '+ack_check', '+irq_wait_max=3000',
                          f'+latency_lines={(1 << IRQ_LINE) | (1 << NMI_LINE):x}',
                          '+latency_max=16'])
