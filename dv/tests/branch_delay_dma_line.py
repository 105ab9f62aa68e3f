from dv.model import isa
from dv.tests.common import Case, align, emit, finish, fixed_write_windows, itcm_rewrite_arg, \
    line_bytes, loop_pairs, nops, program, rewrite_count_problems, sim_lines, trace, wait_loop, \
    zero_backedge_arg
LEAD = (4, 5, 6, 7, 8, 10)  # packets from the trigger to the branch
BEATS, BURSTS = 16, 4   # FIXED writes, one beat a cycle
COUNT = 3
SETTLE = 8              # cycles from the end of a write to the branch commit, one refetch


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops = line // 4
    rewrites = []   # (trigger label, delay line label)
    fixed = []
    branches = []   # (kind, trigger label, branch label)

    # The branch is the last op of a line, so its three delay packets sit in
    # the next line, which the DMA rewrites with its own words while the
    # branch is on its way to EX1. The triggers move along the packets ahead
    # of it, and a wait after each block lets its write end before the next.
    for kind in ('single', 'fixed'):
        for lead in LEAD:
            name = f'open_{kind}_{lead}'
            wait_loop(prog, 127)
            align(prog)
            nops(prog, ops - 1)
            for k in range(lead):
                if k == 0:
                    prog.label(f'{name}_trigger')
                emit(prog, isa.addi(3, 3, 1))
            while (prog.addr + 4) % line:
                emit(prog, isa.addi(4, 4, 1))
            prog.label(f'{name}_branch')
            emit(prog, isa.b(f'{name}_target'))
            prog.label(f'{name}_delay')
            for k in range(3):
                emit(prog, isa.addi(5 + k, 5 + k, 1))
            emit(prog, isa.addi(9, 9, 1))
            prog.label(f'{name}_target')
            emit(prog, isa.addi(10, 10, 1))
            (rewrites if kind == 'single' else fixed).append((f'{name}_trigger', f'{name}_delay'))
            branches.append((kind, lead, f'{name}_trigger', f'{name}_branch'))

    # The same branch inside the body of a loop, in its first pass, so that
    # the delay packets are recorded in the loop buffer.
    for kind in ('single', 'fixed'):
        for lead in LEAD:
            name = f'loop_{kind}_{lead}'
            wait_loop(prog, 127)
            align(prog)
            nops(prog, ops - 3)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_end', COUNT))
            nops(prog, 2)
            prog.label(f'{name}_0')
            for k in range(lead):
                if k == 0:
                    prog.label(f'{name}_trigger')
                emit(prog, isa.addi(3, 3, 1))
            while (prog.addr + 4) % line:
                emit(prog, isa.addi(4, 4, 1))
            prog.label(f'{name}_branch')
            emit(prog, isa.b(f'{name}_target'))
            prog.label(f'{name}_delay')
            for k in range(3):
                emit(prog, isa.addi(5 + k, 5 + k, 1))
            emit(prog, isa.addi(9, 9, 1))
            prog.label(f'{name}_target')
            emit(prog, isa.addi(10, 10, 1))
            emit(prog, isa.addi(11, 11, 1))
            prog.label(f'{name}_end')
            emit(prog, isa.addi(12, 12, 1))
            emit(prog, isa.addi(13, 13, 1))
            (rewrites if kind == 'single' else fixed).append((f'{name}_trigger', f'{name}_delay'))
            branches.append((kind, lead, f'{name}_trigger', f'{name}_branch'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[delay] // line * line, line)
                               for trigger, delay in rewrites)
    fixed_arg = '+itcm_fixed=' + ','.join(
        f'{labels[trigger]:x}:1:{labels[delay] // 16 * 16:x}:{BEATS}:{BURSTS}:4'
        for trigger, delay in fixed)

    # Each branch must commit within one refetch of the later of the end of
    # the write and its own turn, one packet a cycle from the trigger.
    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        windows = {'single': [int(text.split()[-1])
                              for text in sim_lines(case_dir, 'tb control: ITCM rewrite')],
                   'fixed': [high for _, high, _ in fixed_write_windows(case_dir)]}
        if len(windows['fixed']) != len(fixed):
            problems.append(f'{len(windows["fixed"])} FIXED write runs for {len(fixed)} blocks')
            return problems
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        order = {'single': 0, 'fixed': 0}
        for kind, lead, trigger, branch in branches:
            end = windows[kind][order[kind]]
            order[kind] += 1
            started = next((cycle for cycle, pc in commits if pc == labels[trigger]), None)
            done = next((cycle for cycle, pc in commits
                         if pc == labels[branch] and started is not None and cycle > started),
                        None)
            if done is None:
                problems.append(f'{branch} never committed after its trigger')
            elif done > max(end, started + lead) + SETTLE:
                problems.append(f'{branch} committed in cycle {done}, {done - started} cycles '
                                f'after its trigger, and the write to its delay line ended in '
                                f'cycle {end}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, fixed_arg, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace'])
