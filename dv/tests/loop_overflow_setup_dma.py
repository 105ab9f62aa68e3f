from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, log_events, \
    loop_pairs, nops, program, rewrite_count_problems, skipping_handler, zero_backedge_arg

BODY = 36
OVERFLOW = 32
LEAD = 4                     # packets between the trigger and the setup
WRITTEN = (0, 1, 4)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []
    blocks = []

    # The trigger moves toward the setup, so that the DMA write is granted
    # around the commit of the setup and the first packets of the pass. A
    # packet must take one slot whichever copy of its line it runs.
    for lead in range(LEAD):
        for written in WRITTEN:
            name = f'setup_{lead}_{written}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            align(prog)
            prog.label(f'{name}_trigger')
            nops(prog, 1 + lead)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', 2))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            rewrites.append((f'{name}_trigger', f'{name}_{written}'))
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

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(loop_pairs(prog, params))])
