from dv.model import isa
from dv.tests.common import Case, emit, finish, model_exception_problems, program, \
    skipping_handler

COUNT = 5
BODY = 40
MOVES = (29, 30, 31)   # 10 to 8 packets before the end


def build(params):
    prog = program(params)
    skipping_handler(prog, params)

    # Each LOOPI 0 moves LS0 to its own value in every pass. The packets after
    # the move lie past the 32nd slot, which a pass that records nothing never
    # counts, so the handler must never run.
    for move in MOVES:
        name = f'overflow_{move}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(29, labels[f'{name}_after']), f'movk {name} resume'))
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
        emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        emit(prog, isa.nop())
        emit(prog, isa.nop())
        for k in range(BODY):
            prog.label(f'{name}_{k}')
            if k == move:
                emit(prog, isa.mvc_to('ls0', 2))
            else:
                emit(prog, isa.addi(12 + k % 8, 12 + k % 8, k))
        prog.label(f'{name}_after')
        emit(prog, isa.mvc_from(10, 'lc0'))
        emit(prog, isa.mvc_from(11, 'ecause'))
    finish(prog)

    def sim_check(case_dir, result, params):
        return model_exception_problems(case_dir, result)

    return Case(prog, sim_check=sim_check)
