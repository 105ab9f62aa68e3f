from dv.model import isa
from dv.tests.common import Case, emit, finish, program


def build(params):
    prog = program(params)
    emit(prog, isa.movk(1, 7))
    finish(prog)
    return Case(prog, plusargs=['+dma_check', '+dma_gap=25'], max_cycles=400000)
