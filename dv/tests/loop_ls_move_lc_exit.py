from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, flow_problems, last_pass_problems, \
    nops, pass_time_problems, program, read_words, trace, zero_backedge_arg

COUNT = 10
BODY = 12
MOVE = 4           # packet of the move to LS0
CUT = 8            # packet of the guarded move to LC0 or LE0, 3 packets before the end
LATER = 2          # packets that the move to LE0 adds to the body
PASSES = (2, 6)    # pass whose guard lets the move through
LOG = 0x2000       # CYCLO of every pass, one block per run


def build(params):
    prog = program(params)
    labels = prog.labels
    runs = []

    # LOOP0 moves LS0 to its own value in every pass. In one pass a guarded
    # move either writes 1 to LC0, so that the pass is the last one, or moves
    # LE0 two packets on. Each run places the setup at another word of its
    # line, so the end packet and the packet after it fall in one line or in
    # two.
    for kind in ('lc', 'le'):
        for chosen in PASSES:
            for pad in range(params['issue_w']):
                name = f'{kind}_{chosen}_{pad}'
                log = LOG + len(runs) * 4 * COUNT
                const(prog, 20, log)
                emit(prog, isa.movk(23, COUNT))
                emit(prog, isa.movk(25, 0))
                emit(prog, isa.movk(3, 1))
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(4, labels[f'{name}_{BODY + LATER - 1}']),
                                   f'movk {name} le'))
                align(prog)
                nops(prog, pad)
                emit(prog, isa.loop(0, f'{name}_0', f'{name}_{BODY - 1}', 23))
                nops(prog, 2)
                packets = [[isa.nop()] for _ in range(BODY + LATER)]
                packets[0] = [isa.mvc_from(24, 'cyclo')]
                packets[1] = [isa.st(24, 20, 1, pi=True)]
                packets[2] = [isa.addi(25, 25, 1)]
                packets[3] = [isa.cmpi(1, 25, chosen, 'eq')]
                packets[MOVE] = [isa.mvc_to('ls0', 2)]
                packets[CUT] = [isa.mvc_to('lc0', 3, g=('p', 1)) if kind == 'lc'
                                else isa.mvc_to('le0', 4, g=('p', 1))]
                for k, ops in enumerate(packets):
                    prog.label(f'{name}_{k}')
                    emit(prog, *ops)
                prog.label(f'{name}_exit')
                emit(prog, isa.nop())
                runs.append((name, kind, chosen, log))
    finish(prog)

    checks = []
    pairs = []
    for name, kind, chosen, log in runs:
        setup = labels[f'{name}_0'] - 12
        region = {setup + 4 * index: index for index in range(BODY + LATER + 4)}
        if kind == 'lc':
            edges = [(labels[f'{name}_{BODY - 1}'], labels[f'{name}_0'])]
            expected = [(f'pass {k}', BODY) for k in range(1, chosen)]
            last, exit_label = BODY, f'{name}_{BODY}'
        else:
            edges = [(labels[f'{name}_{BODY - 1}'], labels[f'{name}_0']),
                     (labels[f'{name}_{BODY + LATER - 1}'], labels[f'{name}_0'])]
            expected = [(f'pass {k}', BODY if k < chosen else BODY + LATER)
                        for k in range(1, COUNT)]
            last, exit_label = BODY + LATER, f'{name}_exit'
        pairs += edges
        checks.append((name, log, region, edges, expected, last, exit_label))

    def sim_check(case_dir, result, params):
        problems = []
        events = trace(case_dir)
        for name, log, region, edges, expected, last, exit_label in checks:
            stamps = read_words(result.dtcm, log, len(expected) + 1)
            problems += pass_time_problems(name, stamps, expected)
            problems += last_pass_problems(events, name, labels[f'{name}_0'], labels[exit_label],
                                           last)
            slow = flow_problems(events, region, edges)
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
