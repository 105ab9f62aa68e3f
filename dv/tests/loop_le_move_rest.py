from dv.model import isa
from dv.tests.common import Case, align, emit, finish, fixed_write_windows, flow_problems, \
    line_bytes, nops, program, spare_in_bank, trace, wait_loop, zero_backedge_arg
COUNT = 20
SPARE = 0x600      # lines whose first words the DMA rewrites, never run
BEATS = 16         # word beats of each FIXED burst
BURST_CYCLES = 40  # about how long a burst of word beats takes to the ITCM
LE_REGS = (4, 6)   # hold the new ends of the two moves to LE0

# (name, body packets, packet of the move to LS0, (packet of a move to LE0, new end packet)...,
# two-op end packet)
VARIANTS = (
    ('cross', 12, 0, ((7, 15),), True),
    ('second', 16, 4, ((9, 19), (12, 27)), False),
)


def build(params):
    prog = program(params)
    labels = prog.labels
    line = line_bytes(params)
    runs = []

    # Each loop moves LS0 to its own value in every pass, so F0 goes back for
    # the rest line at the first rest packet of the first pass, and then moves
    # LE0 once the rest has begun. In cross the new end packet has two ops, so
    # that it reaches into the next line where the setup leaves it at the last
    # word of a line. In second a move to a later LE0 is followed by one that
    # takes the end two lines further, past the lines that F0 had fetched
    # before the rest line, so F0 must go back for the rest line again. Every
    # pass makes the same moves. The DMA holds the bank of the first rest
    # packet.
    for variant, body, move, ends, wide in VARIANTS:
        last = max(end for _, end in ends)
        for pad in range(min(4, params['issue_w'])):
            name = f'{variant}_{pad}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(2, labels[f'{name}_0']), f'movk {name} ls'))
            for (_, end), register in zip(ends, LE_REGS):
                emit(prog, isa.Ref(lambda address, labels, name=name, end=end, register=register:
                                   isa.movk(register, labels[f'{name}_{end}']),
                                   f'movk {name} le {end}'))
            align(prog)
            nops(prog, pad)
            prog.label(f'{name}_setup')
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{body - 1}', COUNT))
            nops(prog, 2)
            moves = {at: register for (at, _), register in zip(ends, LE_REGS)}
            for k in range(last + 1):
                prog.label(f'{name}_{k}')
                if k == move:
                    emit(prog, isa.mvc_to('ls0', 2))
                elif k in moves:
                    emit(prog, isa.mvc_to('le0', moves[k]))
                elif k == last and wide:
                    emit(prog, isa.addi(5, 5, 1), isa.nop())
                else:
                    emit(prog, isa.addi(8 + k % 4, 8 + k % 4, 1))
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
