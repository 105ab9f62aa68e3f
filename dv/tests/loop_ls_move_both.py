from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, flow_problems, itcm_rewrite_arg, \
    last_pass_problems, line_bytes, nops, pass_time_problems, program, read_words, \
    rewrite_count_problems, trace, zero_backedge_arg

OUTER = 6
INNER = 4          # passes of LOOP0 per outer pass
HEAD = 6           # outer packets before the inner body: move, 2 NOPs, setup, 2 pads
BODY = 12
MOVE = 4           # inner packet of the move to LS0
LOG = 0x2000       # CYCLO of every inner pass, one block per run
SPARE = 0x600      # lines that the DMA rewrites, never run
SPARE_LINES = 4


def build(params):
    prog = program(params)
    labels = prog.labels
    line = line_bytes(params)
    runs = []
    rewrites = []

    # Both loops move their LS to its own value in every pass, LOOP1 in its
    # first packet and LOOP0 7 packets before its end. The tail after the
    # inner end has 5 packets, none (one end packet for both loops), or ends
    # LOOP1 in the line of the inner end packet. The DMA variants rewrite
    # spare lines of both ITCM banks from a sweep of inner packets.
    shared_line = (-4 * (HEAD + 2 + BODY)) % line // 4
    variants = [('apart', 5, 0), ('apart', 5, 2), ('packet', 0, 0), ('packet', 0, 1),
                ('line', 1, shared_line), ('line', params['issue_w'] - 1, shared_line)]
    for dma in (False, True):
        for kind, tail, pad in variants:
            name = f'both_{kind}_{tail}_{pad}' + ('_dma' if dma else '')
            length = HEAD + BODY + tail
            log = LOG + len(runs) * 4 * OUTER * INNER
            const(prog, 20, log)
            emit(prog, isa.movk(5, INNER))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls1'))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(3, labels[f'{name}_{HEAD}']), f'movk {name} ls0'))
            align(prog)
            nops(prog, pad)
            emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{length - 1}', OUTER))
            nops(prog, 2)
            packets = [[isa.nop()] for _ in range(length)]
            packets[0] = [isa.mvc_to('ls1', 2)]
            packets[3] = [isa.loop(0, f'{name}_{HEAD}', f'{name}_{HEAD + BODY - 1}', 5)]
            packets[HEAD] = [isa.mvc_from(24, 'cyclo')]
            packets[HEAD + 1] = [isa.st(24, 20, 1, pi=True)]
            packets[HEAD + MOVE] = [isa.mvc_to('ls0', 3)]
            for k, ops in enumerate(packets):
                prog.label(f'{name}_{k}')
                emit(prog, *ops)
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            runs.append((name, log, length, tail))
            if dma:
                rewrites += [(f'{name}_{HEAD + 5 + number % 7}', number)
                             for number in range(1, OUTER * INNER)]
    finish(prog)

    here = prog.addr
    prog.at(SPARE)
    nops(prog, SPARE_LINES * params['issue_w'])
    prog.at(here)

    rewrite = itcm_rewrite_arg((labels[trigger], count, SPARE, SPARE_LINES * line)
                               for trigger, count in rewrites)
    checks = []
    pairs = []
    for name, log, length, tail in runs:
        setup = labels[f'{name}_0'] - 12
        region = {setup + 4 * index: index for index in range(length + 4)}
        edges = [(labels[f'{name}_{HEAD + BODY - 1}'], labels[f'{name}_{HEAD}']),
                 (labels[f'{name}_{length - 1}'], labels[f'{name}_0'])]
        pairs += edges
        expected = []
        for outer in range(1, OUTER + 1):
            expected += [(f'outer pass {outer}, inner pass {inner}', BODY)
                         for inner in range(1, INNER)]
            if outer < OUTER:
                expected.append((f'outer pass {outer}, last inner pass to the next outer pass',
                                 BODY + tail + HEAD))
        checks.append((name, log, region, edges, expected, BODY + tail))

    # Every inner pass is stamped in its first packet.
    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        events = trace(case_dir)
        for name, log, region, edges, expected, last in checks:
            stamps = read_words(result.dtcm, log, OUTER * INNER)
            problems += pass_time_problems(name, stamps, expected)
            problems += last_pass_problems(events, name, labels[f'{name}_{HEAD}'],
                                           labels[f'{name}_exit'], last)
            slow = flow_problems(events, region, edges)
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(pairs), '+commit_trace'])
