from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, label_address, line_bytes, nops, \
    program, trace, wide_packet

VECTOR_BASE = 0x5000
RUN = 6          # packets after each target, each committed one cycle after the one before
# A fetched B target enters EX1 4 cycles after the B commits, and a BR target
# 5, after one empty EX1 cycle (architecture, Commit).
B_EX1 = 4
BR_EX1 = 5
FAR = 0x400      # far enough that no fetch line of the target is held when the branch commits
MAIN = 0x5000    # the branches, with the backward targets between the boot address and here


def build(params):
    prog = program(params)
    ops = params['issue_w']
    vbytes = params['vlen'] // 8
    line = line_bytes(params)

    emit(prog, isa.b('main'))
    nops(prog, 3)
    backward = prog.addr + FAR
    prog.at(MAIN)
    prog.label('main')
    const(prog, 20, VECTOR_BASE)
    const(prog, 21, VECTOR_BASE + vbytes)
    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))

    # Each case is a branch in straight-line code, three one-op delay packets,
    # and a target far away at op offset k of its line, of one op or of a
    # whole line (crossing into the next line when k > 0), then RUN whole-line
    # packets that cross a line boundary wherever k > 0.
    cases = []     # (branch label, target label, cycles to the target)
    targets = []   # (first label, end label, address) placed after the straight-line code
    sizes = [1, ops]
    for kind in ('b', 'br', 'br_new'):
        for direction in ('forward', 'backward'):
            for offset in range(ops):
                for size in sizes:
                    name = f'{kind}_{direction}_{offset}_{size}'
                    goal = f'{name}_target'
                    if kind in ('br', 'br_new'):
                        register, bias = (16, 0) if kind == 'br' else (17, -4)
                        label_address(prog, register, goal, bias)
                    for _ in range(4):
                        emit(prog, isa.addi(5, 5, 1))
                    prog.label(name)
                    if kind == 'b':
                        emit(prog, isa.b(goal))
                    elif kind == 'br':
                        emit(prog, isa.br(16))
                    else:
                        emit(prog, isa.br(18, n=True), isa.addi(18, 17, 4))
                    for k in range(3):
                        emit(prog, isa.addi(6 + k, 6 + k, 1))
                    emit(prog, isa.addi(9, 9, 1))  # skipped
                    prog.label(f'{name}_back')
                    emit(prog, isa.addi(10, 10, 1))
                    cases.append((name, goal, B_EX1 if kind == 'b' else BR_EX1))
                    targets.append((name, goal, offset, size, direction))
    finish(prog)
    straight_end = prog.addr

    # targets, forward ones above the code and backward ones below it
    forward = (straight_end + FAR) // line * line
    runs = []
    for name, goal, offset, size, direction in targets:
        where = forward if direction == 'forward' else backward
        prog.at(where)
        nops(prog, offset)
        prog.label(goal)
        emit(prog, *wide_packet(params, size))
        for _ in range(RUN):
            emit(prog, *wide_packet(params, ops))
        prog.label(f'{goal}_end')
        emit(prog, isa.b(f'{name}_back'))
        nops(prog, 3)
        align(prog)
        runs.append((goal, f'{goal}_end'))
        if direction == 'forward':
            forward = prog.addr + line
        else:
            backward = prog.addr + line
    if backward > MAIN:
        raise ValueError('backward targets run into the branches')

    labels = prog.labels

    def sim_check(case_dir, result, params):
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        problems = []
        for name, goal, ex1 in cases:
            at, target = labels[name], labels[goal]
            found = [index for index, (_, pc) in enumerate(commits) if pc == at]
            if len(found) != 1:
                problems.append(f'{name}: committed {len(found)} times')
                continue
            index = found[0]
            cycle = commits[index][0]
            after = commits[index + 1:index + 5 + RUN]
            shadow = [c for c, _ in after[:3]]
            if [pc for _, pc in after[3:4]] != [target]:
                problems.append(f'{name}: {after[3][1]:08x} after the shadow, expected '
                                f'{target:08x}')
                continue
            expected = [cycle + 1, cycle + 2, cycle + 3, cycle + ex1]
            expected += [cycle + ex1 + k for k in range(1, RUN + 1)]
            found_cycles = [c for c, _ in after]
            if found_cycles != expected:
                problems.append(f'{name}: branch committed in cycle {cycle}, then '
                                f'{[c - cycle for c in found_cycles]} cycles later, expected '
                                f'{[c - cycle for c in expected]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
