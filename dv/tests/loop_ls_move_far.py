from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, finish, nops, program, trace

COUNT = 6
# body packets, first start, start after the move, with the move 4 packets before the end
MOVES = [(6, 0, 3), (6, 0, 5), (7, 1, 0), (9, 3, 0), (9, 3, 6), (10, 4, 1)]


def build(params):
    prog = program(params)
    edges = []

    # As in loop_ls_move, with every move to LS at the least distance of 4
    # packets before the end. The new start is read in EX1 and reaches the
    # ITCM request in time, so the first back-edge after the move takes no
    # cycle, whether the new start is recorded, ahead of the old start or
    # later in the body.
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
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        pairs = {(labels[end], labels[start]) for end, start in edges}
        problems, seen = backedge_problems(trace(case_dir), pairs)
        problems += [f'back-edge {end} to {start} never taken' for end, start in edges
                     if (labels[end], labels[start]) not in seen]
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
