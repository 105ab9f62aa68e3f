from dv.model import isa
from dv.tests.common import Case, align, emit, finish, fixed_write_windows, flow_problems, \
    line_bytes, nops, program, spare_in_bank, trace, wait_loop, zero_backedge_arg
COUNT = 20
BODY = 12          # packets between the setup's start and end
LATER = 4          # packets that the move to LE adds after the old end
SPARE = 0x600      # lines whose first words the DMA rewrites, never run
BEATS = 16         # word beats of each FIXED burst
BURST_CYCLES = 40  # about how long a burst of word beats takes to the ITCM

# (name, packet of the move to LS, packet of the move to LE or None, two-op end packet)
VARIANTS = (
    ('cross', 4, None, True),
    ('later_end', 0, 7, False),
)


def build(params):
    prog = program(params)
    labels = prog.labels
    line = line_bytes(params)
    runs = []

    # Each loop moves LS0 to its own value in every pass, so F0 is steered to
    # the rest line at the first rest packet of the first pass while it holds
    # the end lines. In cross the move is 7 packets before a two-op end packet
    # that reaches into the next line. In later_end a move to LE0 in the first
    # pass adds four packets after the old end, which lie in the line after
    # the old end line. The DMA holds the bank of the first rest packet.
    for variant, move, end_move, wide in VARIANTS:
        last = BODY - 1 + (LATER if end_move is not None else 0)
        for pad in range(min(4, params['issue_w'])):
            name = f'{variant}_{pad}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
            emit(prog, isa.Ref(lambda address, labels, name=name, last=last:
                               isa.movk(4, labels[f'{name}_{last}']), f'movk {name} le'))
            align(prog)
            nops(prog, pad)
            prog.label(f'{name}_setup')
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(last + 1):
                prog.label(f'{name}_{k}')
                if k == move:
                    emit(prog, isa.mvc_to('ls0', 2))
                elif k == end_move:
                    emit(prog, isa.mvc_to('le0', 4))
                elif k == BODY - 1 and wide:
                    emit(prog, isa.addi(5, 5, 1), isa.nop())
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            wait_loop(prog, 120)
            runs.append((name, move + 3, last))
    finish(prog)

    here = prog.addr
    prog.at(SPARE)
    nops(prog, 2 * params['issue_w'])
    prog.at(here)

    # the spare line of the same bank, counting lines L and L+1 as the two banks
    fixed = []
    for name, rest, last in runs:
        address = spare_in_bank(SPARE, line, labels[f'{name}_{rest}'])
        bursts = COUNT * (last + 1) // BURST_CYCLES + 1
        fixed.append(f'{labels[f"{name}_setup"]:x}:1:{address:x}:{BEATS}:{bursts}:2')
    checks = []
    pairs = []
    for name, _, last in runs:
        region = {labels[f'{name}_setup']: -3, labels[f'{name}_exit']: last + 1}
        region.update({labels[f'{name}_{k}']: k for k in range(last + 1)})
        edge = (labels[f'{name}_{last}'], labels[f'{name}_0'])
        pairs.append(edge)
        checks.append((name, region, edge))

    def sim_check(case_dir, result, params):
        problems = []
        windows = [(low, high) for low, high, _ in fixed_write_windows(case_dir)]
        if len(windows) != len(fixed):
            problems.append(f'{len(windows)} of {len(fixed)} FIXED streams ran')
        events = trace(case_dir)
        commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
        for name, region, edge in checks:
            taken = [cycle for (_, before), (cycle, pc) in zip(commits, commits[1:])
                     if (before, pc) == edge]
            if len(taken) != COUNT - 1:
                problems.append(f'{name}: {len(taken)} back-edges, expected {COUNT - 1}')
            if not any(low <= cycle <= high for cycle in taken for low, high in windows):
                problems.append(f'{name}: no back-edge while the DMA wrote')
            slow = flow_problems(events, region, [edge])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=['+itcm_fixed=' + ','.join(fixed), zero_backedge_arg(pairs),
                          '+commit_trace'])
