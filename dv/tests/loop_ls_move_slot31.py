from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, flow_problems, \
    model_exception_problems, nops, pass_time_problems, program, read_words, skipping_handler, \
    trace, wait_loop, zero_backedge_arg

COUNT = 5
BODY = 40
FALSE_PASS = 3     # pass whose guard fails in the variants that let one fail
LOG = 0x2000       # CYCLO of every pass, one block per run


def build(params):
    prog = program(params)
    labels = prog.labels
    skipping_handler(prog, params)
    runs = []

    # LOOP0 moves LS0 to its own value in its 31st or 32nd packet, so the
    # packets after the 32nd run while the move is in flight or after it has
    # committed. A guarded move either passes its guard in every pass or
    # fails it in one, where that pass records all its packets and the 33rd
    # must raise loop overflow. The handler then leaves the loop, and a wait
    # keeps the first pass of the next run away from the return.
    variants = [(move, guard) for guard in ('none', 'true', 'once') for move in (30, 31)]
    for move, guard in variants:
        name = f'slot_{move}_{guard}'
        log = LOG + len(runs) * 4 * COUNT
        const(prog, 20, log)
        emit(prog, isa.movk(25, 0))
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(29, labels[f'{name}_exit']), f'movk {name} resume'))
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
        align(prog)
        emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        nops(prog, 2)
        packets = [[isa.addi(5 + k % 4, 5 + k % 4, 1)] for k in range(BODY)]
        packets[0] = [isa.mvc_from(24, 'cyclo')]
        packets[1] = [isa.st(24, 20, 1, pi=True)]
        packets[2] = [isa.addi(25, 25, 1)]
        packets[3] = [isa.cmpi(1, 25, FALSE_PASS if guard == 'once' else 0, 'ne')]
        packets[move] = [isa.mvc_to('ls0', 2, g=None if guard == 'none' else ('p', 1))]
        for k, ops in enumerate(packets):
            prog.label(f'{name}_{k}')
            emit(prog, *ops)
        prog.label(f'{name}_exit')
        emit(prog, isa.nop())
        wait_loop(prog, 20)
        runs.append((name, guard, log))
    finish(prog)

    checks = []
    pairs = []
    for name, guard, log in runs:
        setup = labels[f'{name}_0'] - 12
        region = {setup + 4 * index: index for index in range(BODY + 4)}
        edge = (labels[f'{name}_{BODY - 1}'], labels[f'{name}_0'])
        pairs.append(edge)
        passes = FALSE_PASS if guard == 'once' else COUNT
        expected = [(f'pass {k}', BODY) for k in range(1, passes)]
        checks.append((name, log, region, edge, expected))

    # The model decides where the overflow is raised, the trace checks that
    # every pass up to it ran one packet a cycle.
    def sim_check(case_dir, result, params):
        problems = model_exception_problems(case_dir, result)
        raised = [int(fields[3], 16) for fields in map(str.split, result.log) if fields[1] == 'X']
        wanted = [labels[f'{name}_32'] for name, guard, _ in runs if guard == 'once']
        if raised != wanted:
            problems.append(f'model raised at {[hex(pc) for pc in raised]}, expected the 33rd '
                            f'packet of the pass whose guard fails, at '
                            f'{[hex(pc) for pc in wanted]}')
        events = trace(case_dir)
        for name, log, region, edge, expected in checks:
            stamps = read_words(result.dtcm, log, len(expected) + 1)
            problems += pass_time_problems(name, stamps, expected)
            slow = flow_problems(events, region, [edge])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
