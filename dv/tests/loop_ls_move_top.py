from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, steady_loop_check, \
    zero_backedge_arg

COUNT = 8
BODY = 12
MOVE = 4
BELOW = 8   # body packets below the top of the ITCM


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    start = top - 4 * BELOW
    setup = start - 12

    # The loop of 12 one-op packets runs p0 to p7 from the last words of the
    # ITCM and p8 to p11 from address 0, and moves LS0 to its own value in
    # every pass. The setup takes numeric fields because the end lies below
    # the start.
    here = prog.addr
    prog.at(setup)
    emit(prog, isa.loop(0, 3, BODY - 1, 23))
    nops(prog, 2)
    for k in range(BODY):
        prog.at((start + 4 * k) % top)
        if k == MOVE:
            emit(prog, isa.mvc_to('ls0', 2))
        else:
            emit(prog, isa.addi(6 + k % 4, 6 + k % 4, 1))
    emit(prog, isa.br(17))
    nops(prog, 3)
    prog.at(here)

    const(prog, 2, start)
    const(prog, 16, setup)
    emit(prog, isa.movk(23, COUNT))
    emit(prog, isa.Ref(lambda address, labels: isa.movk(17, labels['back']), 'movk back'))
    emit(prog, isa.br(16))
    nops(prog, 3)
    prog.label('back')
    emit(prog, isa.mvc_from(10, 'lc0'))
    emit(prog, isa.mvc_from(11, 'ls0'))
    emit(prog, isa.mvc_from(12, 'le0'))
    finish(prog)

    pairs = [((start + 4 * (BODY - 1)) % top, start)]
    body = {(start + 4 * k) % top: k for k in range(BODY)}
    return Case(prog, sim_check=steady_loop_check(pairs, [('top', body)], COUNT - 1),
                plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
