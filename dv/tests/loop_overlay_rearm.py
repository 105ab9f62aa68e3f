from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    loop_pairs, nops, program, rewrite_count_problems, wait_loop, zero_backedge_arg

BODY = 7
COUNT = 5
PATCHED = ((0, BODY - 1), (2,), (3, 4))   # body packets whose overlay words differ
OLD_STEP, NEW_STEP = 1, 100
RUN_REG = 25


def written_problems(case_dir, labels, blocks):
    """Problems unless the write of each block responded before its branch back
    to the setup committed, so that the branch is a redirect after the write."""
    commits, written = {}, []
    path = case_dir / 'rtl.log'
    for text in path.read_text().splitlines() if path.is_file() else ():
        fields = text.split()
        if fields[1] == '@':
            commits.setdefault(int(fields[2], 16), int(fields[0]))
        elif fields[1] == 'W':
            written.append(int(fields[0]))
    problems = rewrite_count_problems(case_dir, len(blocks))
    for (name, redirect), count in zip(blocks, written):
        branch = commits.get(labels[redirect])
        if branch is None or count > branch:
            problems.append(f'{name}: the write responded at packet {count}, after the '
                            f'redirect at packet {branch}')
    return problems


def written_case(prog, olds, rewrite, pairs, blocks):
    """The case of a test whose blocks each branch back after the DMA wrote
    their lines, with the old words loaded, every pair of `pairs` timed at no
    cycle, and the write of each block checked to respond before its branch."""
    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)

    def sim_check(case_dir, result, params):
        return written_problems(case_dir, labels, blocks)

    return Case(prog, sim_check=sim_check,
                plusargs=[old, rewrite, zero_backedge_arg(pairs), '+commit_trace'])


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    rewrites = []
    blocks = []   # (name, label of the branch that is the redirect)

    # LOOP0 runs its body on the loaded words and falls through. The DMA then
    # writes an overlay at the body's addresses while the core waits in
    # another loop, and a branch goes back to the same setup after the write
    # response. The loop that fell through and the redirect after the write
    # mean that every pass of the second run must run the overlay.
    for shape, patched in enumerate(PATCHED):
        for pad in (0, 1, line // 4 - 1):
            name = f'overlay_{shape}_{pad}'
            emit(prog, isa.movk(RUN_REG, 0))
            align(prog)
            nops(prog, pad)
            prog.label(f'{name}_setup')
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k in patched:
                    emit(prog, isa.addi(20, 20, NEW_STEP + k))
                    olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP + k)))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(RUN_REG, RUN_REG, 1))
            emit(prog, isa.cmpi(4, RUN_REG, 2, 'eq'))
            emit(prog, isa.b(f'{name}_done', g=('p', 4)))
            nops(prog, 3)
            prog.label(f'{name}_trigger')
            emit(prog, isa.nop())
            wait_loop(prog, 100)
            prog.label(f'{name}_back')
            emit(prog, isa.b(f'{name}_setup'))
            nops(prog, 3)
            prog.label(f'{name}_done')
            emit(prog, isa.addi(9, 9, 1))
            low = prog.labels[f'{name}_0'] // line * line
            high = (prog.labels[f'{name}_{BODY - 1}'] // line + 1) * line
            rewrites.append((f'{name}_trigger', low, high - low))
            blocks.append((name, f'{name}_back'))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], 1, low, size) for trigger, low, size in rewrites)
    return written_case(prog, olds, rewrite, loop_pairs(prog, params), blocks)
