from dv.model import isa
from dv.tests.common import Case, emit, finish, nops, program


def build(params):
    prog = program(params)
    emit(prog, isa.movk(1, 5))
    emit(prog, isa.addi(2, 1, 1))
    emit(prog, isa.b('target'))
    emit(prog, isa.addi(3, 2, 1))
    nops(prog, 2)
    emit(prog, isa.addi(4, 4, 1))
    prog.label('target')
    emit(prog, isa.addi(5, 3, 1))
    emit(prog, isa.addi(6, 5, 1))
    finish(prog)
    return Case(prog, plusargs=['+step=6'])
