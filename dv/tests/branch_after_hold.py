from dv.model import isa
from dv.tests.common import SCRATCH_V, Case, emit, finish, nops, program, trace

# A vector op committed in cycle c issues in VR at c + 1 from an empty queue
# and writes at the end of c + L, so a SYNC on its register that reaches EX1
# gap packets later is held L - gap cycles. The timing is that of the sections
# Pipeline and Interfaces between units of the architecture, and SYNC of the
# instruction set.
VALU_LATENCY = 2
VLD_LATENCY = 4
# The branch then finds the vector queue empty, and its delay packets were
# fetched several cycles before it reaches EX1, so it commits at once and its
# B target enters EX1 4 cycles later (section Commit of the architecture).
TARGET_EX1 = 4
DATA = 0x2000


def build(params):
    prog = program(params)
    cases = []  # (branch label, SYNC hold)

    def case(name, producer, latency, gap, redirect):
        if redirect:
            emit(prog, isa.b(f'{name}_go'))
            nops(prog, 3)
            prog.line()
            prog.label(f'{name}_go')
        emit(prog, producer)
        for k in range(gap):
            emit(prog, isa.addi(10 + k, 10 + k, 1))
        emit(prog, isa.sync(1 << SCRATCH_V))
        prog.label(name)
        emit(prog, isa.b(f'{name}_target'))
        for k in range(3):
            emit(prog, isa.addi(3 + k, 3 + k, 1))
        emit(prog, isa.addi(8, 8, 1))  # skipped
        prog.label(f'{name}_target')
        emit(prog, isa.addi(9, 9, 1))
        cases.append((name, latency - gap))

    emit(prog, isa.movk(1, DATA))
    for redirect in (True, False):
        for gap in range(VALU_LATENCY + 1):
            case(f'valu_{gap}_{int(redirect)}', isa.vbcst(SCRATCH_V, 0, 'i32'), VALU_LATENCY, gap,
                 redirect)
        for gap in range(VLD_LATENCY + 1):
            case(f'vld_{gap}_{int(redirect)}', isa.vld(SCRATCH_V, 1, 0, e=2), VLD_LATENCY, gap,
                 redirect)
    finish(prog)
    labels = prog.labels

    def sim_check(case_dir, result, params):
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        index_of = {pc: index for index, (_, pc) in enumerate(commits)}
        problems = []
        for name, hold in cases:
            index = index_of.get(labels[name])
            if index is None or index < 2 or index + 5 > len(commits):
                problems.append(f'{name}: the branch and its neighbours did not all commit')
                continue
            before, sync, branch = (cycle for cycle, _ in commits[index - 2:index + 1])
            found = [sync - before - 1, branch - sync - 1] + \
                [cycle - branch for cycle, _ in commits[index + 1:index + 5]]
            expected = [hold, 0, 1, 2, 3, TARGET_EX1]
            if found != expected:
                problems.append(f'{name}: SYNC held {found[0]}, branch waited {found[1]}, shadow '
                                f'and target at {found[2:]}; expected {hold}, 0 and {expected[2:]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
