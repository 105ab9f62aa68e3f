from dv.model import isa
from dv.tests.common import Case, const, emit, irq_script, finish, log_events, nops, program, \
    sim_lines, wait_loop

BANK = 5
STRIDED_BASE = 0x8000
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
LIMIT = 16


def build(params):
    prog = program(params)
    depth = params['vq_depth']
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    size = 0 if params['vlen'] == 128 else 2  # 16 or 32 rows of one bank
    sweep = depth + 8
    passes = 2 * sweep

    # The handler sits in the vector table, its first packet free of branches
    # and vector ops, so that it commits in its first cycle in EX1. The entry
    # of irq 1 is unused and takes the last delay packet.
    here = prog.addr
    prog.at(4 * params['issue_w'])
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    const(prog, 12, LOAD_BASE + BANK * width)
    const(prog, 15, LOAD_BASE + BANK * width + row)
    emit(prog, isa.movk(13, passes))
    emit(prog, isa.vbcst(9, 13, 'i32'))
    emit(prog, isa.sync(1 << 9))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # entry from a run of plain packets
    prog.label('idle')
    emit(prog, isa.nop())
    wait_loop(prog, 60)

    # Worst case: a taken branch whose delay packets load from the bank that
    # the DMA streams into, behind a queue of one-bank strided loads that the
    # delay packets and the branch target fill up.
    def strided(k, *ops):
        return emit(prog, isa.vlds(1 + k % 8, 10, 11, size), *ops)

    prog.label('top')
    for k in range(depth - 4):
        strided(k)
    prog.label('branch')
    emit(prog, isa.b('target'))
    strided(1, isa.ld(1, 12, 0))
    strided(2, isa.ld(2, 15, 0))
    strided(3, isa.vext(3, 9, 0, 2))
    emit(prog, isa.addi(14, 14, 1))  # skipped
    prog.label('target')
    strided(4)
    prog.label('held')
    strided(5, isa.addi(13, 13, -1))
    emit(prog, isa.sync(0x1FE, m=True))
    emit(prog, isa.cmpi(1, 13, 0, 'gt'))
    emit(prog, isa.b('top', g=('p', 1)))
    nops(prog, 3)
    finish(prog)

    labels = prog.labels
    script = irq_script((labels['idle'], 1, 0, 0, 0, 0, 0),
                        (labels['top'], 0, 0, 0, sweep - 1, 0, 0))
    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:16'

    def sim_check(case_dir, result, params):
        figures = [int(line.split()[2]) for line in sim_lines(case_dir, 'IRQ latency:')]
        problems = []
        if len(figures) < passes // 2:
            problems.append(f'only {len(figures)} interrupt entries were measured')
        returns = [pc for _, _, pc in log_events(case_dir, 'I')]
        if labels['target'] not in returns:
            problems.append('no interrupt was taken right after the delay packets')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, stream, '+ack_check', '+latency_lines=1',
                          f'+latency_max={LIMIT}', '+irq_wait_max=3000'])
