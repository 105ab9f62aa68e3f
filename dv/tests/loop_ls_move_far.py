from dv.tests.common import Case, backedge_problems, finish, program, trace
from dv.tests.loop_ls_move import SHORT, single_block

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
                single_block(prog, name, n, body, first, moved, pad, COUNT)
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
