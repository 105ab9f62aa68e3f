from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, log_events, \
    nops, program, rewrite_count_problems, skipping_handler

BODY = 36
OVERFLOW = 32
TRIGGERS = range(18, OVERFLOW)
WRITTEN = (0, OVERFLOW)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []
    blocks = []

    # The trigger moves one packet at a time, so that in some block the DMA
    # write is granted in the cycle in which packet 31 or 32 is captured.
    # The drop of the loop buffer must not lose that packet's count.
    for trigger in TRIGGERS:
        for written in WRITTEN:
            name = f'sweep_{trigger}_{written}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', 2))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            rewrites.append((f'{name}_{trigger}', f'{name}_{written}'))
            blocks.append(f'{name}_{OVERFLOW}')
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

    return Case(prog, sim_check=sim_check, plusargs=[rewrite])
