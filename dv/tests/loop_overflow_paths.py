from dv.model import isa
from dv.tests.common import Case, align, emit, finish, log_events, nops, program, \
    skipping_handler

BODY = 12
COUNT = 8
PASS_REG, VISIT_REG = 24, 25


def build(params):
    prog = program(params)
    skipping_handler(prog, params)

    # The passes take different paths through a 12-packet body: on odd passes
    # packet 6 branches back to packet 2 or 4 once, which makes a pass of 20
    # or 18 slots, and on even passes the body runs straight. Together the passes
    # record far more than 32 packets, but no pass takes a 33rd slot, so no
    # exception may be raised.
    for back in (2, 4):
        name = f'paths_{back}'
        emit(prog, isa.movk(PASS_REG, 0))
        emit(prog, isa.movk(VISIT_REG, 0))
        align(prog)
        emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        nops(prog, 2)
        for k in range(BODY):
            prog.label(f'{name}_{k}')
            if k == 0:
                emit(prog, isa.addi(PASS_REG, PASS_REG, 1))
            elif k == 1:
                emit(prog, isa.andi(26, PASS_REG, 1))
            elif k == 3:
                emit(prog, isa.cmpi(3, 26, 1, 'eq'))
            elif k == 4:
                emit(prog, isa.cmpi(4, VISIT_REG, 0, 'eq'))
            elif k == 5:
                emit(prog, isa.plog(5, 3, 4, 'and'))
            elif k == 6:
                emit(prog, isa.b(f'{name}_{back}', g=('p', 5)))
            elif k == 7:
                emit(prog, isa.addi(VISIT_REG, VISIT_REG, 1))
            elif k == BODY - 1:
                emit(prog, isa.movk(VISIT_REG, 0))
            else:
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
        emit(prog, isa.mvc_from(6, 'lc0'))
    finish(prog)

    def sim_check(case_dir, result, params):
        raised = [(cause, hex(pc)) for _, cause, pc in log_events(case_dir, 'X')]
        return [f'exceptions {raised}, expected none'] if raised else []

    return Case(prog, sim_check=sim_check)
