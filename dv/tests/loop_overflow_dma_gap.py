from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, log_events, \
    nops, program, rewrite_count_problems, skipping_handler

BODY = 40
SKIP_FROM, SKIP_TO = 3, 24   # the first pass branches over packets 7 to 23
OVERFLOW = 16                # 33rd distinct packet, reached in the second pass
TRIGGERS = ((2, 1), (30, 1), (8, 1), (12, 1))   # (packet, pass) whose commit starts the write
WRITTEN = (4, 10, 30)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []
    blocks = []

    # The first pass runs 23 distinct packets and the second adds the rest,
    # so the count of distinct packets must outlive a DMA write that drops
    # the loop buffer in either pass, and no packet may count twice.
    for trigger, seen in TRIGGERS:
        for written in WRITTEN:
            name = f'gap_{trigger}_{written}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            emit(prog, isa.movk(24, 0))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', 3))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.addi(24, 24, 1))
                elif k == 1:
                    emit(prog, isa.cmpi(3, 24, 1, 'eq'))
                elif k == SKIP_FROM:
                    emit(prog, isa.b(f'{name}_{SKIP_TO}', g=('p', 3)))
                else:
                    emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            rewrites.append((f'{name}_{trigger}', seen, f'{name}_{written}'))
            blocks.append(f'{name}_{OVERFLOW}')
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], seen, labels[written] // line * line, line)
                               for trigger, seen, written in rewrites)

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        raised = [(cause, pc) for _, cause, pc in log_events(case_dir, 'X')]
        expected = [(5, labels[label]) for label in blocks]
        if raised != expected:
            problems.append(f'exceptions {[(c, hex(p)) for c, p in raised]}, '
                            f'expected cause 5 at {[hex(p) for _, p in expected]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[rewrite])
