from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, log_events, \
    loop_pairs, nops, program, rewrite_count_problems, skipping_handler, zero_backedge_arg

BODY = 30
COUNT = 4
TRIGGERS = ((5, 2), (5, COUNT), (20, 2), (28, 3))   # (packet, commit) that starts the write
WRITTEN = (0, 10, 29)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []

    # A body that fits the loop buffer. Each back-edge returns to slot 0, so
    # a DMA write in a later pass must not move any packet past slot 29.
    for trigger, seen in TRIGGERS:
        for written in WRITTEN:
            name = f'later_{trigger}_{seen}_{written}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            rewrites.append((f'{name}_{trigger}', seen, f'{name}_{written}'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], seen, labels[written] // line * line, line)
                               for trigger, seen, written in rewrites)

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        raised = [(cause, hex(pc)) for _, cause, pc in log_events(case_dir, 'X')]
        if raised:
            problems.append(f'exceptions {raised}, expected none')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(loop_pairs(prog, params))])
