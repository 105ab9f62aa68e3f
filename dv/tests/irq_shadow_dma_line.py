from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, irq_script, itcm_rewrite_arg, \
    line_bytes, log_events, loop_pairs, nops, program, rewrite_count_problems, sim_lines, \
    wait_loop, zero_backedge_arg

BANK = 5
LOAD_BASE = 0x4000
TRAFFIC_BASE, TRAFFIC_BYTES = 0x6000, 0x400
LEAD = 8
DELAYS = range(20)
LIMIT = 16


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops = line // 4
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    rewrites = []
    raises = []

    # The handler's first packet commits in its first cycle in EX1.
    here = prog.addr
    prog.at(line)
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    const(prog, 12, LOAD_BASE + BANK * width)
    const(prog, 15, LOAD_BASE + BANK * width + row)
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))
    emit(prog, isa.cmpi(2, 0, 0, 'ne'))

    # A branch in the first pass of a loop, with its delay packets and the
    # packet after them in the next line, which the DMA rewrites with its
    # own words as the branch comes up. The delay packets load from a bank
    # that background DMA traffic also uses. The interrupt rises at a sweep
    # of delays, so that some entries wait for the shadow.
    for kind in ('taken', 'fall'):
        for delay in DELAYS:
            name = f'{kind}_{delay}'
            wait_loop(prog, 40)
            align(prog)
            nops(prog, ops - 3)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_end', 2))
            nops(prog, 2)
            prog.label(f'{name}_0')
            for k in range(LEAD):
                if k == 0:
                    prog.label(f'{name}_trigger')
                emit(prog, isa.addi(3, 3, 1))
            while (prog.addr + 4) % line:
                emit(prog, isa.addi(4, 4, 1))
            emit(prog, isa.b(f'{name}_after', g=None if kind == 'taken' else ('p', 2)))
            prog.label(f'{name}_delay')
            emit(prog, isa.ld(5, 12, 0))
            emit(prog, isa.ld(6, 15, 0))
            emit(prog, isa.addi(7, 7, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.addi(8, 8, 1))
            emit(prog, isa.addi(9, 9, 1))
            prog.label(f'{name}_end')
            emit(prog, isa.addi(10, 10, 1))
            rewrites.append((f'{name}_trigger', f'{name}_delay'))
            raises.append((f'{name}_trigger', delay))
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[delay] // line * line, line)
                               for trigger, delay in rewrites)
    script = irq_script(*[(labels[trigger], 1, 0, delay, delay, 0, 0) for trigger, delay in raises])

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        figures = sim_lines(case_dir, 'IRQ latency:')
        if len(figures) != len(raises):
            problems.append(f'{len(figures)} interrupt entries measured, expected {len(raises)}')
        returns = {pc for _, _, pc in log_events(case_dir, 'I')}
        for kind in ('taken', 'fall'):
            if not any(labels[f'{kind}_{delay}_after'] in returns for delay in DELAYS):
                problems.append(f'no entry of the {kind} blocks waited for the delay packets')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check, traffic=(TRAFFIC_BASE, TRAFFIC_BYTES),
                plusargs=[rewrite, script, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace', '+ack_check', '+latency_lines=1',
                          f'+latency_max={LIMIT}', '+irq_wait_max=3000'])
