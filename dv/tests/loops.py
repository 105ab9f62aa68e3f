from dv.model import isa
from dv.tests.common import Case, emit, finish, nops, program


def build(params):
    prog = program(params)

    # one-packet body
    emit(prog, isa.loopi(0, 'single', 'single', 5))
    nops(prog, 2)
    prog.label('single')
    emit(prog, isa.addi(1, 1, 1))

    # count 0 runs once
    emit(prog, isa.loopi(0, 'once', 'once', 0))
    nops(prog, 2)
    prog.label('once')
    emit(prog, isa.addi(2, 2, 1))

    # nested, both ending on one packet
    emit(prog, isa.loopi(1, 'outer', 'both_end', 3))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.addi(3, 3, 1))
    emit(prog, isa.loopi(0, 'inner', 'both_end', 4))
    nops(prog, 2)
    prog.label('inner')
    emit(prog, isa.addi(4, 4, 1))
    prog.label('both_end')
    emit(prog, isa.addi(5, 5, 1))

    # LOOP with the count in a register
    emit(prog, isa.movk(9, 6))
    emit(prog, isa.loop(0, 'counted', 'counted_end', 9))
    nops(prog, 2)
    prog.label('counted')
    emit(prog, isa.addi(10, 10, 1))
    prog.label('counted_end')
    emit(prog, isa.addi(11, 11, 3))

    # a branch whose second delay packet is the loop end: the back-edge is taken
    emit(prog, isa.loopi(0, 'body', 'body_end', 3))
    nops(prog, 2)
    prog.label('body')
    emit(prog, isa.addi(12, 12, 1))
    emit(prog, isa.b('left'))
    emit(prog, isa.addi(13, 13, 1))
    prog.label('body_end')
    emit(prog, isa.addi(14, 14, 1))
    prog.label('left')
    emit(prog, isa.addi(15, 15, 1))

    # a branch landing right after a loop end packet replaces the back-edge
    emit(prog, isa.loopi(0, 'body2', 'body2_end', 4))
    nops(prog, 2)
    prog.label('body2')
    emit(prog, isa.b('left2'))
    emit(prog, isa.addi(16, 16, 1))
    emit(prog, isa.addi(17, 17, 1))
    prog.label('body2_end')
    emit(prog, isa.addi(18, 18, 1))
    emit(prog, isa.addi(19, 19, 1))  # skipped
    prog.label('left2')
    emit(prog, isa.mvc_from(20, 'lc0'))
    emit(prog, isa.mvc_from(21, 'lc1'))
    finish(prog)
    return Case(prog)
