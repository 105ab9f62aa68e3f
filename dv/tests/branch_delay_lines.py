from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, line_bytes, nops, \
    program, trace, wide_packet

VECTOR_BASE = 0x5000
FAR = 0x400
B_EX1 = 4   # a fetched B target enters EX1 4 cycles after the B commits (architecture, Commit)


def build(params):
    prog = program(params)
    ops = params['issue_w']
    vbytes = params['vlen'] // 8
    line = line_bytes(params)

    def lines_needed(start, sizes):
        """Last line, counted from the branch's own line, that D2 and D3 touch."""
        word = start + 1 + sizes[0]
        last = 0
        for size in sizes[1:]:
            last = max(last, (word + size - 1) // ops)
            word += size
        return last

    const(prog, 20, VECTOR_BASE)
    const(prog, 21, VECTOR_BASE + vbytes)
    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))

    # Delay packet sizes that put D2 and D3 in one line, across two lines, and
    # D3 across into a third line, for a one-op branch at every op offset.
    shapes = sorted({(d1, d2, d3) for d1 in (1, ops - 1) for d2 in (1, 2, ops)
                     for d3 in (1, ops)})
    straight = []  # (branch, previous packet)
    chains = []    # (first branch, chained branch, lines the chained delay packets need)
    far = []       # (label, offset, body) placed after the straight-line code
    for offset in range(ops):
        for shape in shapes:
            tag = f'{offset}_{"_".join(map(str, shape))}'

            # in straight-line code, after one-op packets that let fetch run ahead
            name = f'straight_{tag}'
            align(prog)
            for _ in range(ops + offset - 1):
                emit(prog, isa.addi(5, 5, 1))
            prog.label(f'{name}_before')
            emit(prog, isa.addi(5, 5, 1))
            prog.label(name)
            emit(prog, isa.b(f'{name}_target'))
            for size in shape:
                emit(prog, *wide_packet(params, size))
            emit(prog, isa.addi(9, 9, 1))  # skipped
            prog.label(f'{name}_back')
            far.append((f'{name}_target', 0, None, f'{name}_back'))
            straight.append((name, f'{name}_before'))

            # as the target of a B, at the same offset of a far line
            name = f'chain_{tag}'
            prog.label(name)
            emit(prog, isa.b(f'{name}_second'))
            nops(prog, 3)
            prog.label(f'{name}_back')
            far.append((f'{name}_second', offset, shape, f'{name}_target'))
            far.append((f'{name}_target', 0, None, f'{name}_back'))
            chains.append((name, f'{name}_second', lines_needed(offset, shape)))
    finish(prog)

    prog.at((prog.addr + FAR) // line * line)
    for label, offset, shape, goal in far:
        align(prog)
        nops(prog, offset)
        prog.label(label)
        if shape is None:
            emit(prog, isa.addi(10, 10, 1))
            emit(prog, isa.b(goal))
            nops(prog, 3)
        else:
            emit(prog, isa.b(goal))
            for size in shape:
                emit(prog, *wide_packet(params, size))
            emit(prog, isa.addi(9, 9, 1))  # skipped
        emit(prog, isa.nop())

    labels = prog.labels

    def sim_check(case_dir, result, params):
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        where = {}
        for index, (_, pc) in enumerate(commits):
            where.setdefault(pc, []).append(index)
        problems = []

        def shadow_problems(name, index, ex1):
            cycle = commits[index][0]
            found = [c - cycle for c, _ in commits[index + 1:index + 5]]
            if found != [1, 2, 3, ex1]:
                return [f'{name}: shadow and target {found} cycles after the branch, expected '
                        f'[1, 2, 3, {ex1}]']
            return []

        # the branch commits in its first EX1 cycle
        for name, before in straight:
            indices = where.get(labels[name], [])
            if len(indices) != 1:
                problems.append(f'{name}: committed {len(indices)} times')
                continue
            index = indices[0]
            if commits[index - 1][1] != labels[before]:
                problems.append(f'{name}: not preceded by {before}')
            elif commits[index][0] != commits[index - 1][0] + 1:
                problems.append(f'{name}: committed {commits[index][0] - commits[index - 1][0]} '
                                'cycles after the packet before it')
            problems += shadow_problems(name, index, B_EX1)

        # The chained branch enters EX1 4 cycles after the first. It commits in
        # that cycle when its delay packets lie in the two lines that F0
        # requested for it (architecture, Pipeline), and at most one fetch
        # later otherwise.
        for name, second, needed in chains:
            indices = where.get(labels[name], [])
            if len(indices) != 1:
                problems.append(f'{name}: committed {len(indices)} times')
                continue
            index = indices[0]
            problems += shadow_problems(name, index, B_EX1)
            later = index + 4
            if commits[later][1] != labels[second]:
                continue
            allowed = B_EX1 if needed <= 1 else B_EX1 + 1
            waited = commits[later][0] - commits[index][0]
            if waited > allowed:
                problems.append(f'{second}: committed {waited} cycles after the branch to it, '
                                f'its delay packets reach line +{needed}, expected at most '
                                f'{allowed}')
            problems += shadow_problems(second, later, B_EX1)
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
