from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, finish, nops, program, trace
from dv.tests.loop_ls_move import SHORT

COUNT = 6
# body packets, first start, start after the move, with the move 4 packets before the end
MOVES = [(6, 0, 3), (6, 0, 5), (7, 1, 0), (9, 3, 0), (9, 3, 6), (10, 4, 1)]


def build(params):
    prog = program(params)
    edges = []
    moves = []  # the back-edge right after each move

    # As in loop_ls_move, with every move to LS 4 packets before the end,
    # whether the new start is recorded, ahead of the old start or later in
    # the body. The distance rule asks for 7, so the model must flag every
    # move, and the first back-edge to each new start is not timed. The
    # back-edges of the first pass and of the passes after that one must
    # still take no cycle.
    for n in (0, 1):
        for body, first, moved in MOVES:
            for pad in (0, 1, 3):
                name = f'far{n}_{body}_{first}_{moved}_{pad}'
                emit(prog, isa.movk(24, 0))
                emit(prog, isa.Ref(lambda address, labels, name=name, moved=moved:
                                   isa.movk(25, labels[f'{name}_{moved}']), f'movk {name}'))
                align(prog)
                nops(prog, pad)
                emit(prog, isa.loopi(n, f'{name}_{first}', f'{name}_{body - 1}', COUNT))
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
                for start in {first, moved}:
                    edges.append((f'{name}_{body - 1}', f'{name}_{start}'))
                moves.append((f'{name}_{body - 1}', f'{name}_{moved}'))
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        pairs = {(labels[end], labels[start]) for end, start in edges}
        untimed = {(labels[end], labels[start]) for end, start in moves}
        problems, seen = backedge_problems(trace(case_dir), pairs, untimed)
        problems += [f'back-edge {end} to {start} never taken' for end, start in edges
                     if (labels[end], labels[start]) not in seen]
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'], flags=[SHORT])
