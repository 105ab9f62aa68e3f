from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program


def build(params):
    prog = program(params)
    const(prog, 1, 0)
    const(prog, 2, 5)
    emit(prog, isa.cmpi(1, 0, 0, 'eq'))  # p1 = 1

    # B forward, the delay packets execute
    emit(prog, isa.b('forward'))
    emit(prog, isa.addi(3, 3, 1))
    emit(prog, isa.addi(3, 3, 2))
    emit(prog, isa.addi(3, 3, 4))
    emit(prog, isa.addi(3, 3, 8))  # skipped
    prog.label('forward')
    emit(prog, isa.addi(3, 3, 16))

    # guard failing: falls through after the same delay packets
    emit(prog, isa.b('forward', g=('!p', 1)))
    nops(prog, 3)

    # backward branch counting down
    prog.label('again')
    emit(prog, isa.addi(1, 1, 1))
    emit(prog, isa.cmp(2, 1, 2, 'lt'))
    emit(prog, isa.b('again', g=('p', 2)))
    emit(prog, isa.addi(4, 4, 1))
    nops(prog, 2)

    # BR to a register, and to a register written by the delay packets' neighbour
    target = isa.Ref(lambda address, labels: isa.movk(5, labels['by_register']), 'movk')
    prog.emit(isa.packet([target]))
    emit(prog, isa.br(5))
    emit(prog, isa.addi(6, 6, 1))
    emit(prog, isa.movk(5, 0))
    emit(prog, isa.addi(6, 6, 2))
    emit(prog, isa.addi(6, 6, 100))  # skipped
    prog.label('by_register')
    emit(prog, isa.addi(6, 6, 4))

    # branch packet that also writes, and a branch to the packet after its delay packets
    emit(prog, isa.b('next'), isa.addi(7, 7, 1))
    nops(prog, 3)
    prog.label('next')
    emit(prog, isa.addi(7, 7, 2))
    finish(prog)
    return Case(prog)
