from dv.model import isa
from dv.tests.common import Case, emit, finish, model_exception_problems, nops, program, \
    skipping_handler

BODY = 24


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    resume = isa.Ref(lambda address, labels: isa.movk(29, labels['after']), 'movk')
    prog.emit(isa.packet([resume]))
    emit(prog, isa.movk(24, 0))
    emit(prog, isa.loopi(0, 'body_0', f'body_{BODY - 1}', 2))
    nops(prog, 2)

    # The first pass branches back once from packet 16 to packet 2, so it
    # runs 42 packets in 24 addresses. Slots follow the packets as they run,
    # so packet 14 of the second visit takes the 33rd slot and raises the
    # loop-overflow exception. The model gives the exceptions.
    for k in range(BODY):
        prog.label(f'body_{k}')
        if k == 14:
            emit(prog, isa.cmpi(1, 24, 0, 'eq'))
        elif k == 15:
            emit(prog, isa.addi(24, 24, 1))
        elif k == 16:
            emit(prog, isa.b('body_2', g=('p', 1)))
        else:
            emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
    prog.label('after')
    emit(prog, isa.mvc_from(5, 'lc0'))
    finish(prog)

    def sim_check(case_dir, result, params):
        return model_exception_problems(case_dir, result)

    return Case(prog, sim_check=sim_check)
