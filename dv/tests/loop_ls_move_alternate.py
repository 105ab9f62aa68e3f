from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, flow_problems, last_pass_problems, \
    nops, pass_time_problems, program, read_words, trace, zero_backedge_arg

OUTER = 16
LENGTH = 24        # LOOP1 body packets
MOVE = 2           # packet of the guarded move to LS1
SETUP = 10         # packet of the LOOPI 0 setup
INNER = 4          # LOOP0 body packets
INNER_COUNT = 4
LOG = 0x2000       # CYCLO of every outer pass, one block per run


def build(params):
    prog = program(params)
    labels = prog.labels
    first = SETUP + 3
    last = first + INNER - 1
    pass_packets = LENGTH + INNER * (INNER_COUNT - 1)
    runs = []

    # LOOP1 moves LS1 to its own value in every other pass, so a pass that
    # records its whole body follows one that records only its head, and the
    # inner loop sits in the part of the body that the move leaves unrecorded.
    # p1 is set in the tail for the next pass. Each run places the LOOP1
    # setup at another word of its line.
    for pad in range(min(4, params['issue_w'])):
        name = f'alternate_{pad}'
        log = LOG + len(runs) * 4 * OUTER
        const(prog, 20, log)
        emit(prog, isa.movk(25, 0))
        emit(prog, isa.cmpi(1, 25, 1, 'eq'))
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
        align(prog)
        nops(prog, pad)
        emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{LENGTH - 1}', OUTER))
        nops(prog, 2)
        packets = [[isa.addi(5 + k % 4, 5 + k % 4, 1)] for k in range(LENGTH)]
        packets[0] = [isa.mvc_from(24, 'cyclo')]
        packets[1] = [isa.st(24, 20, 1, pi=True)]
        packets[MOVE] = [isa.mvc_to('ls1', 2, g=('p', 1))]
        packets[SETUP] = [isa.loopi(0, f'{name}_{first}', f'{name}_{last}', INNER_COUNT)]
        packets[SETUP + 1] = [isa.nop()]
        packets[SETUP + 2] = [isa.nop()]
        packets[last + 1] = [isa.addi(25, 25, 1)]
        packets[last + 2] = [isa.andi(26, 25, 1)]
        packets[last + 3] = [isa.cmpi(1, 26, 0, 'ne')]
        for k, ops in enumerate(packets):
            prog.label(f'{name}_{k}')
            emit(prog, *ops)
        prog.label(f'{name}_exit')
        emit(prog, isa.nop())
        runs.append((name, log))
    finish(prog)

    checks = []
    pairs = []
    for name, log in runs:
        setup = labels[f'{name}_0'] - 12
        region = {setup + 4 * index: index for index in range(LENGTH + 4)}
        edges = [(labels[f'{name}_{last}'], labels[f'{name}_{first}']),
                 (labels[f'{name}_{LENGTH - 1}'], labels[f'{name}_0'])]
        pairs += edges
        checks.append((name, log, region, edges))

    def sim_check(case_dir, result, params):
        problems = []
        events = trace(case_dir)
        expected = [(f'outer pass {k}', pass_packets) for k in range(1, OUTER)]
        for name, log, region, edges in checks:
            stamps = read_words(result.dtcm, log, OUTER)
            problems += pass_time_problems(name, stamps, expected)
            problems += last_pass_problems(events, name, labels[f'{name}_0'],
                                           labels[f'{name}_exit'], pass_packets)
            slow = flow_problems(events, region, edges)
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
