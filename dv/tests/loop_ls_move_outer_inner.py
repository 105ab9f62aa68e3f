from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, last_pass_problems, nops, \
    pass_time_problems, program, read_words, trace, zero_backedge_arg

OUTER = 40
PADS = 2             # NOP packets after each setup
INNER_AT = 4         # outer packet of the LOOPI 0 setup
INNER_BODY = 4
LOG = 0x2000         # CYCLO of every outer pass, one block per run
VARIANTS = {'long': (2, 25), 'short': (6, 12)}  # inner count, outer body packets


def build(params):
    prog = program(params)
    labels = prog.labels
    runs = []

    # LOOP1 moves LS1 to its own value in its first packet, so each pass
    # records no more than its head, and LOOP0 runs in the part of the pass
    # that comes from fetch. Each run places the LOOP1 setup at another word
    # of its line.
    for variant, (count, length) in VARIANTS.items():
        for pad in range(params['issue_w']):
            name = f'{variant}_{pad}'
            log = LOG + len(runs) * 4 * OUTER
            first = INNER_AT + 1 + PADS
            const(prog, 20, log)
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name}'))
            align(prog)
            nops(prog, pad)
            emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{length - 1}', OUTER))
            nops(prog, PADS)
            packets = [[isa.nop()] for _ in range(length)]
            packets[0] = [isa.mvc_to('ls1', 2)]
            packets[1] = [isa.mvc_from(24, 'cyclo')]
            packets[2] = [isa.st(24, 20, 1, pi=True)]
            packets[INNER_AT] = [isa.loopi(0, f'{name}_{first}',
                                           f'{name}_{first + INNER_BODY - 1}', count)]
            for k in range(first, first + INNER_BODY):
                packets[k] = [isa.addi(1, 1, 1)]
            for k, ops in enumerate(packets):
                prog.label(f'{name}_{k}')
                emit(prog, *ops)
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            pass_packets = length + INNER_BODY * (count - 1)
            runs.append((name, log, pass_packets, (f'{name}_{length - 1}', f'{name}_0'),
                         (f'{name}_{first + INNER_BODY - 1}', f'{name}_{first}')))
    finish(prog)

    pairs = [(labels[end], labels[start])
             for *_, outer, inner in runs for end, start in (outer, inner)]

    # Every outer pass runs its body once and the inner body count times, one
    # packet a cycle. The stamp is taken in the second packet.
    def sim_check(case_dir, result, params):
        problems = []
        events = trace(case_dir)
        for name, log, pass_packets, _, _ in runs:
            stamps = read_words(result.dtcm, log, OUTER)
            expected = [(f'outer pass {k}', pass_packets) for k in range(1, OUTER)]
            problems += pass_time_problems(name, stamps, expected)
            problems += last_pass_problems(events, name, labels[f'{name}_1'],
                                           labels[f'{name}_exit'], pass_packets - 1)
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
