from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program, vector_fill


def build(params):
    prog = program(params)
    two = params['n_salu'] > 1
    step = params['vlen'] // 32
    load_vectors(prog, params, 30, 0x2000, (1, 2))
    const(prog, 5, 0x00030007)
    const(prog, 6, 0x11)
    const(prog, 10, 0x400)
    const(prog, 13, 0x3000)
    emit(prog, isa.cmpi(1, 0, 0, 'eq'))  # p1 = 1
    emit(prog, isa.cmpi(2, 0, 0, 'ne'))  # p2 = 0
    emit(prog, isa.cmpi(3, 0, 0, 'ne'))  # p3 = 0

    def off(rd, value):
        """SALU producers of rd whose guards fail, one or both units."""
        ops = [isa.movk(rd, value, g=('p', 2))]
        if two:
            ops.append(isa.movk(rd, value + 1, g=('p', 3)))
        return ops

    # scalar operands of vector ops take the value at packet start
    emit(prog, *off(5, 100), isa.variths(3, 1, 5, 'i16', 0, 'add', n=True))
    emit(prog, *off(5, 101), isa.vcmps(1, 2, 5, 'i16', 'lt', n=True))
    emit(prog, *off(6, 5), isa.vwin(4, 1, 2, 6, n=True))
    emit(prog, *off(5, 102), isa.vmacs(0, 1, 5, ow=True, n=True))
    emit(prog, *off(6, 7), isa.vmacb(1, 2, 1, 6, ow=True, n=True))
    emit(prog, *off(5, 103), isa.vbcst(5, 5, 'c16', n=True))
    emit(prog, *off(6, 104), isa.st(6, 10, 0, n=True))

    # a guard on the .new predicate of a failing producer reads p1 as it was
    emit(prog, isa.cmpi(1, 0, 0, 'ne', g=('p', 2)), isa.st(5, 10, 1, g=('p.new', 1)))
    emit(prog, isa.cmpi(1, 0, 0, 'ne', g=('p', 3)), isa.st(6, 10, 2, g=('!p.new', 1)))

    # consumer and producer both guarded, the consumer passing
    emit(prog, *off(5, 105), isa.st(5, 10, 3, n=True, g=('p', 1)))

    # .new register of BR whose producer fails: the branch goes to the old value
    target = isa.Ref(lambda address, labels: isa.movk(12, labels['landing']), 'movk')
    prog.emit(isa.packet([target]))
    emit(prog, *off(12, 0x40), isa.br(12, n=True))
    nops(prog, 3)
    emit(prog, isa.addi(14, 14, 1))  # skipped
    prog.label('landing')
    vector_fill(prog, 1)
    emit(prog, isa.vmova(6, 0, 0), isa.vlpmov(0, 7, 1))
    emit(prog, isa.vmova(8, 1, 0))
    vector_fill(prog, 3)
    for reg in (3, 4, 5, 6, 7, 8):
        emit(prog, isa.vst(reg, 13, step, e=2, pi=True))
    nops(prog, 2)
    finish(prog)
    return Case(prog)
