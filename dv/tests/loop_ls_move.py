from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, finish, nops, program, trace

BODY = 16    # one-op packets, so the body covers several fetch lines
COUNT = 6
# body packets, first start, start after the move; the move sits in the packet
# after the first start, from 3 to 14 packets before the end
MOVES = [(16, 0, 6), (16, 4, 0), (16, 0, 0), (12, 0, 8), (8, 3, 0), (8, 0, 7), (6, 1, 0),
         (5, 0, 3), (5, 0, 4)]
SHORT = 'fewer than 7 packets before its end packet'


def single_block(prog, name, n, body, first, moved, pad, count=COUNT):
    """One loop of `body` packets from `first` whose start moves to packet
    `moved` in its second pass, by a move to LS in the packet after the first
    start."""
    emit(prog, isa.movk(24, 0))
    emit(prog, isa.Ref(lambda address, labels, name=name, moved=moved:
                       isa.movk(25, labels[f'{name}_{moved}']), f'movk {name}'))
    align(prog)
    nops(prog, pad)
    emit(prog, isa.loopi(n, f'{name}_{first}', f'{name}_{body - 1}', count))
    nops(prog, 2)
    for k in range(body):
        prog.label(f'{name}_{k}')
        if k == first:
            emit(prog, isa.cmpi(1, 24, 1, 'eq'))
        elif k == first + 1:
            emit(prog, isa.mvc_to(f'ls{n}', 25, g=('p', 1)))
        elif k == body - 1:
            emit(prog, isa.addi(24, 24, 1))
        else:
            emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
    emit(prog, isa.addi(9, 9, 1))


def build(params):
    prog = program(params)
    edges = []  # (end label, start label)

    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))

    # One loop whose start moves in its second pass, after the first pass has
    # captured the body. The compare sits in the first packet of the first
    # start, and the move in the packet after it.
    for n in (0, 1):
        for body, first, moved in MOVES:
            for pad in (0, 1, 3):
                name = f'single{n}_{body}_{first}_{moved}_{pad}'
                single_block(prog, name, n, body, first, moved, pad)
                if body - first - 2 >= 7:
                    for start in {first, moved}:
                        edges.append((f'{name}_{body - 1}', f'{name}_{start}'))

    # An outer LOOP1 whose start moves later in its second pass while an
    # inner LOOP0 of two packets runs inside both starts.
    for pad in (0, 2):
        name = f'nested_{pad}'
        emit(prog, isa.movk(24, 0))
        emit(prog, isa.Ref(lambda address, labels, name=name: isa.movk(25, labels[f'{name}_3']),
                           f'movk {name}'))
        align(prog)
        nops(prog, pad)
        emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        nops(prog, 2)
        for k in range(BODY):
            prog.label(f'{name}_{k}')
            if k == 0:
                emit(prog, isa.cmpi(1, 24, 1, 'eq'))
            elif k == 1:
                emit(prog, isa.mvc_to('ls1', 25, g=('p', 1)))
            elif k == 3:
                emit(prog, isa.loopi(0, f'{name}_7', f'{name}_8', 3))
            elif k == BODY - 1:
                emit(prog, isa.addi(24, 24, 1))
            else:
                emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
        emit(prog, isa.addi(9, 9, 1))
        edges += [(f'{name}_8', f'{name}_7'), (f'{name}_{BODY - 1}', f'{name}_0'),
                  (f'{name}_{BODY - 1}', f'{name}_3')]
    finish(prog)

    labels = prog.labels

    # A move to LS fewer than 7 packets before the end breaks the distance
    # rule, which the model must flag, and its back-edges are not timed. Every other
    # back-edge, before and after the move, must follow the end with no
    # bubble.
    def sim_check(case_dir, result, params):
        pairs = {(labels[end], labels[start]) for end, start in edges}
        problems, seen = backedge_problems(trace(case_dir), pairs)
        problems += [f'back-edge {end} to {start} never taken' for end, start in edges
                     if (labels[end], labels[start]) not in seen]
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'], flags=[SHORT])
