from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, last_pass_problems, nops, \
    pass_time_problems, program, read_words, trace, zero_backedge_arg

OUTER = 3
INNER = 30
BODY = 12
MOVE = 4           # inner packet of the move to LS0, 7 packets before the inner end
PADS = 2           # NOP packets after each setup
TAIL = 3           # outer packets after the inner end, the last one ending LOOP1
LOG = 0x2000       # CYCLO of every inner pass, one block per run


def build(params):
    prog = program(params)
    labels = prog.labels
    head = 1 + PADS
    length = head + BODY + TAIL
    runs = []

    # LOOP0 moves LS0 to its own value in every pass while LOOP1 is live
    # around it. Each run places the LOOP1 setup at another word of its line.
    for pad in range(params['issue_w']):
        name = f'inner_{pad}'
        log = LOG + len(runs) * 4 * OUTER * INNER
        const(prog, 20, log)
        emit(prog, isa.movk(23, INNER))
        align(prog)
        nops(prog, pad)
        emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{length - 1}', OUTER))
        nops(prog, PADS)
        packets = [[isa.nop()] for _ in range(length)]
        packets[0] = [isa.loop(0, f'{name}_{head}', f'{name}_{head + BODY - 1}', 23)]
        packets[head] = [isa.mvc_from(24, 'cyclo')]
        packets[head + 1] = [isa.st(24, 20, 1, pi=True), isa.mvc_from(2, 'ls0')]
        packets[head + MOVE] = [isa.mvc_to('ls0', 2)]
        for k, ops in enumerate(packets):
            prog.label(f'{name}_{k}')
            emit(prog, *ops)
        prog.label(f'{name}_exit')
        emit(prog, isa.nop())
        runs.append((name, log))
    finish(prog)

    # Every inner pass runs BODY packets, and from the last inner pass of one
    # outer pass to the first of the next the tail, the LOOP1 back-edge, the
    # LOOP0 setup and its pads come in between.
    expected = []
    for outer in range(1, OUTER + 1):
        expected += [(f'outer pass {outer}, inner pass {inner}', BODY) for inner in range(1, INNER)]
        if outer < OUTER:
            expected.append((f'outer pass {outer}, last inner pass to the next outer pass',
                             BODY + TAIL + head))

    pairs = []
    for name, _ in runs:
        pairs += [(labels[f'{name}_{head + BODY - 1}'], labels[f'{name}_{head}']),
                  (labels[f'{name}_{length - 1}'], labels[f'{name}_0'])]

    def sim_check(case_dir, result, params):
        problems = []
        events = trace(case_dir)
        for name, log in runs:
            stamps = read_words(result.dtcm, log, OUTER * INNER)
            problems += pass_time_problems(name, stamps, expected)
            problems += last_pass_problems(events, name, labels[f'{name}_{head}'],
                                           labels[f'{name}_exit'], BODY + TAIL)
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
