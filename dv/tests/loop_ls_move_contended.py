from dv.model import isa
from dv.tests.common import SCRATCH_V, Case, align, emit, finish, itcm_rewrite_arg, line_bytes, \
    nops, program, sim_lines, trace
from dv.tests.loop_ls_move import SHORT

FAR_LINES = 9        # lines between the new start and the move, more than the fetch buffer holds
LEADS = range(13)    # commits from the start of the write to the move
SPARE = 0x600        # lines that the DMA rewrites, never run
SPARE_LINES = 4


def build(params):
    prog = program(params)
    line = line_bytes(params)
    width = params['issue_w']

    # A move to LS0 or LS1 exactly 4 packets before its end packet sends F0
    # to a new start that lies in neither buffer, as in irq_entry_contended
    # but with no interrupt. The DMA writes spare lines of both ITCM banks,
    # starting from a commit that sweeps from the move to 12 packets before
    # it, so that its beats meet the fetch of the new start in some blocks.
    # The fetch can wait 3 cycles for the bank, which is why the distance
    # rule asks for 7 packets. The model must flag every move, and the
    # back-edge to the new start is not timed.
    far = [isa.addi(9, 9, 1), isa.nop(), isa.vbcst(SCRATCH_V, 0, 'i32')]
    far.append(isa.addi(11, 11, 1) if params['n_salu'] > 1 else isa.ld(10, 12, 0))
    emit(prog, isa.movk(12, 0x2000))
    blocks = []
    for n in (0, 1):
        for lead in LEADS:
            name = f'move_{n}_{lead}'
            order = []
            for reg, label in ((5, f'{name}_far'), (6, f'{name}_move'), (7, f'{name}_end')):
                order.append(emit(prog, isa.Ref(lambda address, labels, reg=reg, label=label:
                                                isa.movk(reg, labels[label]), f'movk {label}')))
            order.append(emit(prog, isa.movk(8, 2)))
            order.append(emit(prog, isa.mvc_to(f'ls{n}', 6)))
            order.append(emit(prog, isa.mvc_to(f'le{n}', 7)))
            order.append(emit(prog, isa.mvc_to(f'lc{n}', 8)))
            align(prog)
            prog.label(f'{name}_far')
            for _ in range(FAR_LINES * width // len(far)):
                order.append(emit(prog, *far))
            prog.label(f'{name}_move')
            emit(prog, isa.mvc_to(f'ls{n}', 5))
            nops(prog, 3)
            prog.label(f'{name}_end')
            emit(prog, isa.nop())
            for _ in range(32):
                emit(prog, isa.addi(3, 3, 1))
            blocks.append((name, order[-lead] if lead else prog.labels[f'{name}_move']))
    finish(prog)

    here = prog.addr
    prog.at(SPARE)
    nops(prog, SPARE_LINES * width)
    prog.at(here)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((trigger, 1, SPARE, SPARE_LINES * line) for _, trigger in blocks)

    def sim_check(case_dir, result, params):
        problems = []
        windows = [(int(text.split()[11]), int(text.split()[13]))
                   for text in sim_lines(case_dir, 'tb control: ITCM rewrite')]
        if len(windows) != len(blocks):
            return [f'{len(windows)} of {len(blocks)} ITCM rewrites ran']

        # Some write must still be running in the cycle after the move is in EX1.
        commits = {}
        for cycle, kind, _, pc in trace(case_dir):
            if kind == 'commit':
                commits.setdefault(pc, cycle)
        met = sum(any(low <= commits.get(labels[f'{name}_move'], -9) + 1 <= high
                      for low, high in windows) for name, _ in blocks)
        if met == 0:
            problems.append('no ITCM write ran in the cycle after a move to LS')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[rewrite, '+commit_trace'], flags=[SHORT])
