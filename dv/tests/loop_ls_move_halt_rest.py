from dv.model import isa
from dv.tests.common import Case, align, emit, finish, flow_problems, nops, program, sim_lines, \
    trace, zero_backedge_arg
from dv.tests.halt_patch import halt_arg

COUNT = 12
BODY = 12
MOVE = 4
HALT_PASS = 3      # pass whose trigger packet starts the halt
TRIGGERS = (6, 7, 8)
STEPS = (0, 2)


def build(params):
    prog = program(params)
    labels = prog.labels
    runs = []

    # LOOP0 moves LS0 to its own value in p4 of every pass, so the pass runs
    # the rest of its body from fetch. A halt starts from a packet of the
    # rest and lands a few packets later, before p9 for one of the triggers,
    # and the run resumes at once or after two steps.
    for steps in STEPS:
        for trigger in TRIGGERS:
            name = f'rest_{trigger}_{steps}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.mvc_to('ls0', 2) if k == MOVE else isa.addi(5 + k % 4, 5 + k % 4, 1))
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            runs.append((name, trigger, steps))
    finish(prog)

    halt = halt_arg((labels[f'{name}_{trigger}'], HALT_PASS, steps, 0, 0)
                    for name, trigger, steps in runs)
    checks = []
    pairs = []
    for name, _, _ in runs:
        setup = labels[f'{name}_0'] - 12
        region = {setup + 4 * index: index for index in range(BODY + 4)}
        edge = (labels[f'{name}_{BODY - 1}'], labels[f'{name}_0'])
        pairs.append(edge)
        checks.append((name, region, edge))

    # A halt shows in the trace only as a gap, so the step over it and the
    # stepped packets are cut out of the trace before it is timed.
    def sim_check(case_dir, result, params):
        problems = []
        halted = [int(text.split()[-1]) for text in sim_lines(case_dir, 'tb control: halted at')]
        stepped = [int(text.split()[-2]) for text in sim_lines(case_dir, 'tb control: step ')]
        if len(halted) != len(runs):
            return [f'{len(halted)} halts, expected {len(runs)}']
        events = trace(case_dir)
        cut, landed = [], {}
        index, skip = 0, 0
        for event in events:
            if index < len(halted) and event[0] > halted[index]:
                cut.append((halted[index], 'halt', 0, 0))
                _, _, steps = runs[index]
                skip = sum(stepped[:sum(r[2] for r in runs[:index + 1])][-steps:]) if steps else 0
                skip += 1
                index += 1
            cut.append(event)
            if skip and event[1] == 'commit':
                landed.setdefault(runs[index - 1][0], event[3])
                skip -= 1
                if skip:
                    cut.append((event[0], 'halt', 0, 0))
        places = set()
        for name, region, edge in checks:
            where = region.get(landed.get(name), -4) - 3
            places.add(where)
            if not MOVE + 3 <= where < BODY:
                problems.append(f'{name}: the halt landed before packet {where}, not in the '
                                f'rest of the body')
            slow = flow_problems(cut, region, [edge])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        if 9 not in places:
            problems.append(f'no halt landed before p9, only before {sorted(places)}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[halt, zero_backedge_arg(pairs),
                                                     '+commit_trace'])
