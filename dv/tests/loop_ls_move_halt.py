from dv.model import isa
from dv.tests.common import Case, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    nops, program, sim_lines, trace
from dv.tests.halt_patch import halt_arg

OLD_STEP, NEW_STEP = 1, 100
COUNT = 12
MOVE = 4
HALT_PASS = 2      # pass whose p7 triggers the halt
WRITE_PASS = 4     # pass whose p0 starts the second write
BRANCH_PASS = 8    # pass whose guarded branch in p1 is taken
STEPS = (0, 2)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    first = 8                       # first tail packet of the line patched while halted
    body = first + 2 * params['issue_w']
    olds = []
    halts = []      # (trigger label, steps, patched label, bytes)
    rewrites = []   # (trigger label, patched label, bytes)
    branches = []   # branch label

    # LOOP0 moves LS0 to its own value in p4 of every pass, so every pass
    # records nothing from there to its end. The halt lands in the tail of one
    # pass, where the DMA writes the first tail line. The next line is written
    # two passes later, and the branch in p1 that is taken four passes after
    # that lands in p5 of its pass. From that landing on, the second line must
    # run its new words in every pass.
    for steps in STEPS:
        name = f'halt_{steps}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(2, labels[f'{name}_0']), f'movk {name}'))
        emit(prog, isa.movk(23, COUNT))
        emit(prog, isa.movk(25, 0))
        emit(prog, isa.cmpi(2, 25, 1, 'eq'))
        while (prog.addr + 4 * (3 + first)) % line:
            emit(prog, isa.nop())
        emit(prog, isa.loop(0, f'{name}_0', f'{name}_{body - 1}', 23))
        nops(prog, 2)
        for k in range(body):
            prog.label(f'{name}_{k}')
            if k == 1:
                emit(prog, isa.b(f'{name}_5', g=('p', 2)))
            elif k == MOVE:
                emit(prog, isa.mvc_to('ls0', 2))
            elif k == 5:
                emit(prog, isa.addi(25, 25, 1))
            elif k == 6:
                emit(prog, isa.cmpi(2, 25, BRANCH_PASS, 'eq'))
            elif k >= first:
                emit(prog, isa.addi(20 + k % 4, 20 + k % 4, NEW_STEP + k))
                olds.append((f'{name}_{k}', isa.addi(20 + k % 4, 20 + k % 4, OLD_STEP + k)))
            else:
                emit(prog, isa.nop())
        nops(prog, 4)
        halts.append((f'{name}_7', steps, f'{name}_{first}', line))
        rewrites.append((f'{name}_0', f'{name}_{first + params["issue_w"]}', line))
        branches.append(f'{name}_1')
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    halt = halt_arg((labels[trigger], HALT_PASS, steps, labels[patched], size)
                    for trigger, steps, patched, size in halts)
    rewrite = itcm_rewrite_arg((labels[trigger], WRITE_PASS, labels[patched], size)
                               for trigger, patched, size in rewrites)

    def sim_check(case_dir, result, params):
        problems = []
        stopped = len(sim_lines(case_dir, 'tb control: halted'))
        written = sim_lines(case_dir, 'tb control: ITCM rewrite')
        if (stopped, len(written)) != (len(halts), len(halts) + len(rewrites)):
            problems.append(f'{stopped} halts and {len(written)} ITCM rewrites, expected '
                            f'{len(halts)} and {len(halts) + len(rewrites)}')
            return problems

        # The second write of each loop must respond before its branch commits.
        commits = {}
        for cycle, kind, _, pc in trace(case_dir):
            if kind == 'commit':
                commits.setdefault(pc, []).append(cycle)
        ends = [int(text.split()[-1]) for text in written][1::2]
        for label, end in zip(branches, ends):
            cycles = commits.get(labels[label], [])
            if len(cycles) < BRANCH_PASS + 1:
                problems.append(f'{label} committed {len(cycles)} times')
            elif cycles[BRANCH_PASS] <= end:
                problems.append(f'{label} taken in cycle {cycles[BRANCH_PASS]}, before the '
                                f'write that ended in cycle {end}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[old, halt, rewrite, '+commit_trace'])
