from dv.model import isa
from dv.tests.common import Case, emit, finish, program

BOOT = 0x1100


def build(params):
    prog = program(params)
    prog.at(BOOT)
    emit(prog, isa.movk(1, 7))
    emit(prog, isa.addi(2, 1, 1))
    emit(prog, isa.loopi(0, 'body', 'body', 4))
    emit(prog, isa.nop())
    emit(prog, isa.nop())
    prog.label('body')
    emit(prog, isa.addi(3, 3, 2))
    finish(prog)
    return Case(prog, boot=BOOT, plusargs=['+boot_running', '+ack_check'])
