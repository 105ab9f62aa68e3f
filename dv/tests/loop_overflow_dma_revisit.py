from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, loop_pairs, \
    model_exception_problems, nops, program, rewrite_count_problems, skipping_handler, \
    zero_backedge_arg

BODY = 40
BACK_FROM, BACK_TO = 12, 4   # the first visit of packet 12 branches back to packet 4
TRIGGERS = (2, 7)            # first commit of the packet starts the write
WRITTEN = (4, 14, 30)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []

    # The pass runs packets 4 to 15 twice, and each visit takes slots of its
    # own, so packet 20 takes the 33rd slot. A DMA write before or after the
    # second visit must not change the count. The model gives the exceptions.
    for trigger in TRIGGERS:
        for written in WRITTEN:
            name = f'revisit_{trigger}_{written}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            emit(prog, isa.movk(25, 0))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', 2))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == BACK_FROM - 2:
                    emit(prog, isa.cmpi(3, 25, 0, 'eq'))
                elif k == BACK_FROM:
                    emit(prog, isa.b(f'{name}_{BACK_TO}', g=('p', 3)))
                elif k == BACK_FROM + 1:
                    emit(prog, isa.addi(25, 25, 1))
                else:
                    emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            rewrites.append((f'{name}_{trigger}', f'{name}_{written}'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[written] // line * line, line)
                               for trigger, written in rewrites)

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites)) \
            + model_exception_problems(case_dir, result)

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(loop_pairs(prog, params))])
