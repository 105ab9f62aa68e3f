from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, log_events, \
    loop_pairs, nops, program, rewrite_count_problems, skipping_handler, zero_backedge_arg

BODY = 39
TRIGGERS = (2, 10, 18, 26)   # first-pass packets whose commit starts the write
WRITTEN = (4, 30)            # body packet whose line is written: recorded already, or not yet


def build(params):
    # The DMA rewrites a line of the body with its own words during the
    # first pass. The write leaves the loop buffer as it is, and the packet
    # that takes the 33rd slot must raise the loop-overflow exception.
    return overflow_case(params, 'over', BODY, TRIGGERS, WRITTEN)


def overflow_case(params, prefix, body, triggers, written_packets, overflow=32):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []
    blocks = []

    for trigger in triggers:
        for written in written_packets:
            name = f'{prefix}_{trigger}_{written}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{body - 1}', 2))
            nops(prog, 2)
            for k in range(body):
                prog.label(f'{name}_{k}')
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            rewrites.append((f'{name}_{trigger}', f'{name}_{written}'))
            blocks.append(f'{name}_{overflow}')
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[written] // line * line, line)
                               for trigger, written in rewrites)

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        raised = [(cause, pc) for _, cause, pc in log_events(case_dir, 'X')]
        expected = [(5, labels[label]) for label in blocks]
        if raised != expected:
            problems.append(f'exceptions {[(c, hex(p)) for c, p in raised]}, '
                            f'expected cause 5 at {[hex(p) for _, p in expected]}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(loop_pairs(prog, params))])
