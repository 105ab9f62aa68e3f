from dv.model import isa
from dv.tests.common import SCRATCH_V, Case, const, emit, finish, nops, program, trace

BANK = 6
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
STRIDED_BASE = 0x8000
TARGET_EX1 = 4  # F0, F1, PA and DC of the target after the commit cycle
# A BR target reaches F0 a cycle after the commit, which costs that cycle when
# the target is not already in the fetch buffer.
REGISTER_EX1 = (4, 5)


def build(params):
    prog = program(params)
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    ops = params['issue_w']
    size = 0 if params['vlen'] == 128 else 2
    cases = []  # (branch, target, stalls allowed)

    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    const(prog, 12, LOAD_BASE + BANK * width)
    const(prog, 15, LOAD_BASE + BANK * width + row)

    def scalar(k):
        return isa.addi(3 + k % 4, 3 + k % 4, 1)

    def branch(name, op, delay_ops=((), (), ()), stalls=False, branch_ops=()):
        prog.label(name)
        emit(prog, op, *branch_ops)
        for k, extra in enumerate(delay_ops):
            emit(prog, scalar(k), *extra)
        emit(prog, isa.addi(8, 8, 1))  # skipped
        cases.append((name, f'{name}_target', stalls))

    def target(name, offset):
        """The target packets, offset ops into a fresh fetch line."""
        prog.line()
        nops(prog, offset)
        prog.label(f'{name}_target')
        for k in range(3):
            emit(prog, scalar(k))

    # immediate targets at every op offset of a line, forward and backward
    for offset in range(ops):
        name = f'forward_{offset}'
        branch(name, isa.b(f'{name}_target'))
        target(name, offset)
    for offset in range(ops):
        name = f'backward_{offset}'
        emit(prog, isa.b(f'{name}_skip'))
        nops(prog, 3)
        target(name, offset)
        emit(prog, isa.b(f'{name}_done'))
        nops(prog, 3)
        prog.line()
        prog.label(f'{name}_skip')
        emit(prog, isa.nop())
        branch(name, isa.b(f'{name}_target'))
        prog.label(f'{name}_done')
        emit(prog, isa.nop())

    # register targets, loaded and produced in the branch packet
    for offset in range(ops):
        name = f'register_{offset}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(16, labels[f'{name}_target']), f'movk {name}'))
        branch(name, isa.br(16))
        target(name, offset)
    for offset in range(ops):
        name = f'new_{offset}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(17, labels[f'{name}_target'] - 4), f'movk {name}'))
        branch(name, isa.br(18, n=True), branch_ops=[isa.addi(18, 17, 4)])
        target(name, offset)

    # taken branches back to back, each target a branch
    names = [f'chain_{k}' for k in range(4)]
    emit(prog, isa.b(names[0]))
    nops(prog, 3)
    for k, name in enumerate(names):
        prog.line()
        nops(prog, k % ops)
        prog.label(name)
        goal = names[k + 1] if k + 1 < len(names) else f'{name}_target'
        emit(prog, isa.b(goal))
        for j in range(3):
            emit(prog, scalar(j))
        cases.append((name, goal, False))
    target(names[-1], 1)

    # a full vector queue behind a one-bank strided load, vector ops in the shadow
    for offset in (0, ops - 1):
        name = f'queue_{offset}'
        emit(prog, isa.vlds(1, 10, 11, size))
        for _ in range(params['vq_depth'] - 2):
            emit(prog, isa.vbcst(SCRATCH_V, 0, 'i32'))
        vector = [isa.vbcst(SCRATCH_V, 0, 'i32')]
        branch(name, isa.b(f'{name}_target'), (vector, vector, vector), branch_ops=vector)
        target(name, offset)
        emit(prog, isa.sync(0x2))

    # A loop end packet among the delay packets: its back-edge takes no cycle,
    # and as the third delay packet it gives way to the target.
    for slot in (1, 2, 3):
        for count in (1, 2, 3):
            name = f'loop_{slot}_{count}'
            emit(prog, isa.loopi(0, f'{name}_start', f'{name}_end', count))
            nops(prog, 2)
            prog.label(name)
            emit(prog, isa.b(f'{name}_target'))
            prog.label(f'{name}_start')
            for k in range(slot):
                if k == slot - 1:
                    prog.label(f'{name}_end')
                emit(prog, scalar(k))
            for k in range(slot, 4):
                emit(prog, scalar(k))
            cases.append((name, f'{name}_target', False))
            target(name, slot % ops)

    # scalar bank waits in the branch packet and the first two delay packets
    for offset in range(ops):
        for kind in ('immediate', 'register'):
            name = f'stall_{kind}_{offset}'
            if kind == 'register':
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(16, labels[f'{name}_target']), f'movk {name}'))
            op = isa.b(f'{name}_target') if kind == 'immediate' else isa.br(16)
            branch(name, op, ([isa.ld(25, 15, 0)], [isa.ld(26, 12, 0)], []), stalls=True,
                   branch_ops=[isa.ld(24, 12, 0)])
            target(name, offset)
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        problems = []
        stalled = 0
        for name, goal_name, stalls in cases:
            at = labels[name]
            goal = labels[goal_name]
            seen = 0
            for index, (cycle, pc) in enumerate(commits[:-5]):
                if pc != at:
                    continue
                seen += 1
                shadow = commits[index + 1:index + 4]
                landed, next_cycle = commits[index + 4], commits[index + 5][0]
                if landed[1] != goal:
                    problems.append(f'{name}: {landed[1]:08x} followed the shadow, expected '
                                    f'{goal:08x}')
                    continue
                register = name.startswith(('register', 'new', 'stall_register'))
                late = [cycle + ex1 for ex1 in (REGISTER_EX1 if register else (TARGET_EX1,))]
                found = [c for c, _ in shadow]
                expected = [cycle + 1, cycle + 2, cycle + 3]
                if stalls:
                    late = [max(shadow[-1][0] + 1, at) for at in late]
                    stalled += shadow[-1][0] - cycle > 3
                    found = expected = []
                if found != expected or landed[0] not in late:
                    problems.append(f'{name}: branch committed in cycle {cycle}, shadow in {found} '
                                    f'and target in {landed[0]}, expected {expected} and {late}')
                elif next_cycle != landed[0] + 1:
                    problems.append(f'{name}: the packet after the target committed '
                                    f'{next_cycle - landed[0]} cycles after it')
            if seen == 0:
                problems.append(f'{name}: the branch never committed')
        if stalled == 0:
            problems.append('no delay packet waited for its bank')
        return problems

    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:16'
    return Case(prog, sim_check=sim_check, plusargs=[stream, '+commit_trace'])
