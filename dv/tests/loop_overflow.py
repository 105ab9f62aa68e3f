from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, skipping_handler


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    resume = isa.Ref(lambda address, labels: isa.movk(29, labels['after']), 'movk')
    prog.emit(isa.packet([resume]))
    emit(prog, isa.loopi(0, 'body', 'body_end', 2))
    nops(prog, 2)
    prog.label('body')
    for k in range(39):
        emit(prog, isa.addi(1, 1, 1))
    prog.label('body_end')
    emit(prog, isa.addi(2, 2, 1))
    prog.label('after')
    emit(prog, isa.mvc_from(3, 'lc0'))
    finish(prog)
    return Case(prog)
