from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, flow_problems, nops, \
    pass_time_problems, program, read_words, trace, zero_backedge_arg

COUNT = 100
BODY = 12
MOVE = 4           # packet of the move to LS0
BRANCH = 5         # packet of the guarded branch out of the body
TAKEN = (2, 10)    # pass that takes the branch
STRAIGHT = 40      # packets at the branch target
LOG = 0x2000       # CYCLO of every pass, one block per run


def build(params):
    prog = program(params)
    labels = prog.labels
    runs = []

    # LOOP0 moves LS0 to its own value in every pass and is left by a taken
    # branch while LC0 is still far above 1, so it stays live while the
    # straight-line code at the target runs. Each run places the setup and
    # the target at other words of their lines.
    for taken in TAKEN:
        for pad in range(params['issue_w']):
            name = f'out_{taken}_{pad}'
            log = LOG + len(runs) * 4 * COUNT
            const(prog, 20, log)
            emit(prog, isa.movk(23, COUNT))
            emit(prog, isa.movk(25, 0))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
            align(prog)
            nops(prog, pad)
            emit(prog, isa.loop(0, f'{name}_0', f'{name}_{BODY - 1}', 23))
            nops(prog, 2)
            packets = [[isa.nop()] for _ in range(BODY)]
            packets[0] = [isa.mvc_from(24, 'cyclo')]
            packets[1] = [isa.st(24, 20, 1, pi=True)]
            packets[2] = [isa.addi(25, 25, 1)]
            packets[3] = [isa.cmpi(2, 25, taken, 'eq')]
            packets[MOVE] = [isa.mvc_to('ls0', 2)]
            packets[BRANCH] = [isa.b(f'{name}_out', g=('p', 2))]
            for k, ops in enumerate(packets):
                prog.label(f'{name}_{k}')
                emit(prog, *ops)
            prog.label(f'{name}_back')
            emit(prog, isa.nop())
            runs.append((name, taken, pad, log))
    finish(prog)

    # STRAIGHT-LINE CODE
    for name, taken, pad, _ in runs:
        align(prog)
        nops(prog, (pad + 1) % params['issue_w'])
        prog.label(f'{name}_out')
        for k in range(STRAIGHT):
            emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
        emit(prog, isa.b(f'{name}_back'))
        nops(prog, 3)

    checks = []
    pairs = []
    for name, taken, _, log in runs:
        setup = labels[f'{name}_0'] - 12
        loop_region = {setup + 4 * index: index for index in range(BODY + 3)}
        out = labels[f'{name}_out']
        straight = {out + 4 * index: index for index in range(STRAIGHT + 4)}
        edge = (labels[f'{name}_{BODY - 1}'], labels[f'{name}_0'])
        pairs.append(edge)
        expected = [(f'pass {k}', BODY) for k in range(1, taken)]
        checks.append((name, log, loop_region, straight, edge, expected))

    def sim_check(case_dir, result, params):
        problems = []
        events = trace(case_dir)
        for name, log, loop_region, straight, edge, expected in checks:
            stamps = read_words(result.dtcm, log, len(expected) + 1)
            problems += pass_time_problems(name, stamps, expected)
            slow = flow_problems(events, loop_region, [edge])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps in the loop, the first {slow[0]}')
            slow = flow_problems(events, straight, [])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps after the branch, the first '
                                f'{slow[0]}')
            if not any(kind == 'commit' and pc in straight for _, kind, _, pc in events):
                problems.append(f'{name}: the branch target never ran')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
