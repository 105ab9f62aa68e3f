from dv.model import isa
from dv.tests.common import Case, const, emit, finish, load_vectors, nops, program, vector_fill

PLAIN_FNS = (0, 1, 2, 3, 4, 5, 6, 8, 9)
SATURATING_FNS = (0, 1, 4, 5)
COMPLEX_FNS = (0, 1, 5, 7)


def build(params):
    prog = program(params)
    load_vectors(prog, params, 30, 0x2000, (1, 2))
    const(prog, 5, 0x80017FFF)
    const(prog, 6, 3)
    const(prog, 7, 40)
    targets = iter(range(3, 11))

    def dest():
        nonlocal targets
        try:
            return next(targets)
        except StopIteration:
            targets = iter(range(3, 11))
            return next(targets)

    for t in range(4):
        fns = [(fn, 0) for fn in (COMPLEX_FNS if t == 3 else PLAIN_FNS)]
        fns += [(fn, 1) for fn in (COMPLEX_FNS if t == 3 else SATURATING_FNS)]
        for fn, saturate in fns:
            emit(prog, isa.varith(dest(), 1, 2, t, saturate, fn))
        # complex VARITHS sits in its own test
        for fn in (() if t == 3 else (0, 1, 2, 3)):
            emit(prog, isa.variths(dest(), 1, 5, t, 0, fn))
            if fn < 2:
                emit(prog, isa.variths(dest(), 1, 5, t, 1, fn))
        for kind in range(4):
            for rnd in (range(4) if kind >= 2 else (0,)):
                for sh in (0, 1, 7):
                    emit(prog, isa.vshi(dest(), 1, sh, t, kind, rnd))
                for rs in (6, 7):
                    emit(prog, isa.vshr(dest(), 2, rs, t, kind, rnd))
        if t != 3:
            for cond in range(8):
                emit(prog, isa.vcmp(cond, 1, 2, t, cond))
                emit(prog, isa.vcmps(cond, 1, 5, t, cond))
    for fn in range(5):
        emit(prog, isa.vlogic(dest(), 1, 2, fn))
    vector_fill(prog, 2)
    nops(prog, 2)
    finish(prog)
    return Case(prog)
