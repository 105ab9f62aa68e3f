from dv.model import isa
from dv.tests.common import Case, emit, finish, nops, program

BOOT = 0x1234  # inside a fetch line on every build


def build(params):
    prog = program(params)
    prog.at(BOOT)
    emit(prog, isa.movk(1, 5), isa.b('next'))
    emit(prog, isa.addi(2, 1, 1))
    nops(prog, 2)
    prog.label('next')
    emit(prog, isa.mvc_from(3, 'csr'))
    emit(prog, isa.addi(4, 2, 1))
    finish(prog)
    return Case(prog, boot=BOOT, plusargs=['+boot_check', '+ack_check'])
