from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    nops, program, rewrite_count_problems, sim_lines, trace, SCRATCH_V

COUNT = 6
WAIT = 80
OLD_STEP, NEW_STEP = 1, 100
PLACES = ('start', 'first', 'last', 'cross', 'moves')


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops_per_line = params['issue_w']
    patched = []
    rewrites = []
    blocks = []

    def line_of(address):
        return address // line

    # A wait loop runs from the loop buffer while the DMA writes a line that
    # sits in the fetch buffer behind it, outside the wait loop's lines. The
    # loop set up after the wait holds that line in its body. No redirect
    # comes between the write and the setup, so the first pass may record
    # the old or the new step, and every later pass must replay what it
    # recorded.
    for distance in (2, 3, 4):
        for place in PLACES:
            if place == 'start' and distance * ops_per_line > 12:
                continue  # the start field of LOOPI reaches 15 words
            if place == 'moves' and distance != 3:
                continue
            name = f'd{distance}_{place}'
            align(prog)
            prog.label(f'{name}_trigger')
            emit(prog, isa.nop())
            emit(prog, isa.loopi(0, 3, 0, WAIT))
            nops(prog, 2)
            emit(prog, isa.nop())
            wait_line = line_of(prog.addr - 4)
            target = wait_line + distance

            # The moves arm LOOP0 as a handler restores it, LC0 last.
            if place == 'moves':
                for register, value in (('ls0', f'{name}_start'), ('le0', f'{name}_end')):
                    emit(prog, isa.Ref(lambda address, labels, value=value:
                                       isa.movk(14, labels[value]), f'movk {value}'))
                    emit(prog, isa.mvc_to(register, 14))
                emit(prog, isa.movk(14, COUNT))
                prog.label(f'{name}_setup')
                emit(prog, isa.mvc_to('lc0', 14))
                target = line_of(prog.addr) + 2
            else:
                prog.label(f'{name}_setup')
                emit(prog, isa.loopi(0, f'{name}_start', f'{name}_end', COUNT))
            nops(prog, 2)
            if place == 'start':
                while prog.addr < target * line:
                    emit(prog, isa.nop())
            prog.label(f'{name}_start')

            # fillers up to the patched op, then at least one more line
            stop_at = target * line + (4 * (ops_per_line - 1) if place == 'last' else 0)
            if place == 'cross':
                stop_at -= 4
            while prog.addr < stop_at:
                size = min(3, (stop_at - prog.addr) // 4)
                emit(prog, *[isa.addi(6, 6, 1), isa.nop(), isa.vbcst(SCRATCH_V, 6, 'i32')][:size])
            if place == 'cross':
                emit(prog, isa.nop(), isa.addi(20, 20, NEW_STEP))
                patch_address = prog.addr - 4
            else:
                patch_address = prog.addr
                emit(prog, isa.addi(20, 20, NEW_STEP))
            patched.append((patch_address, isa.addi(20, 20, OLD_STEP)))
            assert line_of(patch_address) == target
            for j in range(ops_per_line):
                if j == ops_per_line - 1:
                    prog.label(f'{name}_end')
                emit(prog, isa.addi(5 + j % 4, 5 + j % 4, 2))
            emit(prog, isa.addi(10, 10, 1))
            rewrites.append((f'{name}_trigger', target * line))
            blocks.append((name, place))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg(patched)
    rewrite = itcm_rewrite_arg((labels[label], 1, address, line) for label, address in rewrites)

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        if problems:
            return problems

        # the write response of each block comes before its loop setup commits
        done = {}
        for text in sim_lines(case_dir, 'tb control: ITCM rewrite'):
            fields = text.split()
            done[int(fields[8], 16)] = int(fields[13])
        events = [event for event in trace(case_dir) if event[1] == 'commit']
        commits = {}
        for cycle, _, _, pc in events:
            commits.setdefault(pc, cycle)
        for (name, _), (_, address) in zip(blocks, rewrites):
            setup = commits.get(labels[f'{name}_setup'])
            if address not in done or setup is None:
                problems.append(f'{name}: no rewrite or no setup commit in the trace')
            elif done[address] >= setup:
                problems.append(f'{name}: write ended in cycle {done[address]}, '
                                f'setup committed in cycle {setup}')

        # The write costs no back-edge a cycle.
        for name, _ in blocks:
            end, start = labels[f'{name}_end'], labels[f'{name}_start']
            edges = [events[k][0] - events[k - 1][0] - 1 for k in range(1, len(events))
                     if events[k - 1][3] == end and events[k][3] == start]
            if len(edges) != COUNT - 1 or any(edges):
                problems.append(f'{name}: back-edges with {edges} empty EX1 cycles, expected '
                                f'{COUNT - 1} with none')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[old, rewrite, '+commit_trace'])
