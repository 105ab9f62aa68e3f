from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, loop_pairs, \
    model_exception_problems, nops, program, rewrite_count_problems, skipping_handler, \
    zero_backedge_arg

BODY = 40
SKIP_FROM, SKIP_TO = 3, 24   # the first pass branches over packets 7 to 23
TRIGGERS = ((2, 1), (30, 1), (8, 1), (12, 1))   # (packet, pass) whose commit starts the write
WRITTEN = (4, 10, 30)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []

    # The first pass skips packets 7 to 23 and the second runs them all, so
    # packet 32 of the second pass takes the 33rd slot. A DMA write in either
    # pass must not change the count. The model gives the exceptions.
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
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], seen, labels[written] // line * line, line)
                               for trigger, seen, written in rewrites)

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites)) \
            + model_exception_problems(case_dir, result)

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(loop_pairs(prog, params))])
