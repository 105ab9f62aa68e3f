from dv.model import isa
from dv.tests.common import Case, bank_layout, const, counting_handler, emit, finish, irq_script, \
    log_events, nops, program, strided_size

BUS = 0x80000000
BANK = 2
STRIDED_BASE = 0x8000
PASSES = 24


def axi_requests(case_dir):
    """(kind, address) of every AR and AW the slave accepted, and the W beats."""
    requests, beats = [], 0
    path = case_dir / 'axi.log'
    for line in (path.read_text().splitlines() if path.is_file() else []):
        fields = line.split()
        if fields and fields[0] in ('AR', 'AW'):
            requests.append(('r' if fields[0] == 'AR' else 'w', int(fields[1], 16)))
        elif fields and fields[0] == 'W':
            beats += 1
    return requests, beats


def build(params):
    prog = program(params)
    depth = params['vq_depth']
    width, row = bank_layout(params)
    size = strided_size(params)
    rows = params['vlen'] // 8 >> size  # cycles of one strided load
    counting_handler(prog, params)

    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    const(prog, 12, BUS)
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # A load held behind a full queue and a store held by SYNC, each on the
    # master port, with an irq raised at a different cycle in every pass.
    emit(prog, isa.loopi(1, 'pass', 'pass_end', PASSES))
    nops(prog, 2)
    prog.label('pass')
    for k in range(depth + 1):
        emit(prog, isa.vlds(1 + k % 8, 10, 11, size))
    prog.label('queue_held')
    emit(prog, isa.vlds(1, 10, 11, size), isa.ld(2, 12, 0, pi=True))
    emit(prog, isa.vlds(2, 10, 11, size))
    prog.label('before_sync')
    emit(prog, isa.addi(3, 3, 1))
    prog.label('sync_held')
    emit(prog, isa.sync(0x1FE, m=True), isa.st(3, 12, 1, pi=True))
    emit(prog, isa.add(4, 4, 2))
    prog.label('pass_end')
    emit(prog, isa.nop())
    finish(prog)

    labels = prog.labels
    script = irq_script((labels['pass'], 0, 0, depth - 2, depth + rows, 0, 0),
                        (labels['before_sync'], 0, 0, 1, 4, 0, 0))

    def sim_check(case_dir, result, params):
        seen, beats = axi_requests(case_dir)
        wanted = [(kind, address) for kind, address, _, _ in result.model.axi.accesses]
        problems = []
        if seen != wanted:
            problems.append(f'the slave saw {len(seen)} requests {seen[:4]}..., '
                            f'expected {len(wanted)} {wanted[:4]}...')
        if beats != sum(kind == 'w' for kind, _ in wanted):
            problems.append(f'{beats} W beats for {sum(k == "w" for k, _ in wanted)} stores')
        returns = {pc for _, _, pc in log_events(case_dir, 'I')}
        for name in ('queue_held', 'sync_held'):
            if labels[name] not in returns:
                problems.append(f'no irq was taken at the {name.replace("_", " ")} packet')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+ack_check', '+irq_wait_max=5000', '+axi_latency=12',
                          '+axi_gap=20'])
