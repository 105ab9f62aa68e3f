from dv.model import isa
from dv.tests.common import Case, bank_layout, const, counting_handler, emit, finish, irq_script, \
    log_events, nops, program, strided_size

BANK = 3
STRIDED_BASE = 0x8000
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
PASSES = 40


def build(params):
    prog = program(params)
    depth = params['vq_depth']
    width, row = bank_layout(params)
    counting_handler(prog, params)

    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    const(prog, 12, LOAD_BASE + BANK * width)
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))
    size = strided_size(params)

    def strided(k, *ops):
        return emit(prog, isa.vlds(1 + k % 8, 10, 11, size), *ops)

    # SYNC held behind a queue of one-bank strided loads
    for k in range(depth):
        prog.label(f'sync_fill{k}')
        strided(k)
    prog.label('sync_held')
    emit(prog, isa.sync(0x1FE, m=True), isa.addi(5, 5, 1))

    # packets held by the full queue
    for k in range(depth + 6):
        prog.label(f'full{k}')
        strided(k, isa.addi(6, 6, 1))
    emit(prog, isa.sync(0x1FE, m=True))

    # packets held by a load that waits for the DMA's bank
    emit(prog, isa.loopi(0, 'bank_load', 'bank_end', PASSES))
    nops(prog, 2)
    prog.label('bank_load')
    emit(prog, isa.ld(7, 12, 0))
    prog.label('bank_held')
    emit(prog, isa.addi(8, 8, 1))
    emit(prog, isa.nop())
    prog.label('bank_end')
    emit(prog, isa.nop())
    finish(prog)

    labels = prog.labels
    script = irq_script((labels[f'sync_fill{depth - 1}'], 1, 0, 2, 2, 0, 0),
                        (labels[f'full{depth}'], 1, 0, 1, 1, 0, 0),
                        (labels['bank_load'], 0, 0, 0, 5, 0, 0))
    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:8'

    def sim_check(case_dir, result, params):
        returns = [pc for _, _, pc in log_events(case_dir, 'I')]
        problems = []
        if labels['sync_held'] not in returns:
            problems.append('no interrupt was taken at the SYNC packet')
        held = {labels[f'full{k}'] for k in range(depth + 1, depth + 6)}
        if not held.intersection(returns):
            problems.append('no interrupt was taken at a packet held by the full queue')
        if labels['bank_held'] not in returns:
            problems.append('no interrupt was taken at the packet behind the waiting load')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, stream, '+ack_check', '+irq_wait_max=3000'])
