from dv.model import isa
from dv.tests.common import Case, emit, finish, program, sim_lines
from dv.tests.dma_traffic import body

TRAFFIC = (0x8000, 0x400)
RESET_PLUSARGS = ['+boot_running', '+reset_run_high', '+reset_accept_check', '+axi_latency=8']


def bus_program(params, stores=True):
    """An uncached load in the second packet, the earliest a bus address can be formed."""
    prog = program(params)
    emit(prog, isa.movk(1, 0x8000))
    emit(prog, isa.ld(2, 1, 0))
    emit(prog, isa.ld(3, 1, 5, size=1, z=True))
    if stores:
        emit(prog, isa.nop())
        emit(prog, isa.st(2, 1, 4))
        emit(prog, isa.ld(4, 1, 4))
    emit(prog, isa.ld(5, 1, -3, size=1))
    body(prog, params)
    finish(prog)
    return prog


def slave_runs(case_dir):
    """Requests on the master port as (kind, address), and W beats, split at each reset."""
    runs = [([], 0)]
    path = case_dir / 'axi.log'
    for line in (path.read_text().splitlines() if path.is_file() else []):
        fields = line.split()
        if fields and fields[0] == 'reset':
            runs.append(([], 0))
        elif fields and fields[0] in ('AR', 'AW'):
            runs[-1][0].append(('r' if fields[0] == 'AR' else 'w', int(fields[1], 16)))
        elif fields and fields[0] == 'W':
            runs[-1] = (runs[-1][0], runs[-1][1] + 1)
    return runs


def second_run_problems(case_dir, result):
    runs = slave_runs(case_dir)
    seen, beats = runs[-1]
    wanted = [(kind, address) for kind, address, _, _ in result.model.axi.accesses]
    writes = sum(kind == 'w' for kind, _ in wanted)
    problems = []
    if len(runs) < 3:
        problems.append(f'axi.log shows {len(runs) - 1} resets, expected at least 2')
    if seen != wanted:
        problems.append(f'after the reset the slave saw {seen}, expected {wanted}')
    if beats != writes:
        problems.append(f'after the reset the slave saw {beats} W beats for {writes} stores')
    return problems


def build(params):
    prog = bus_program(params)

    def sim_check(case_dir, result, params):
        problems = second_run_problems(case_dir, result)
        if not sim_lines(case_dir, 'tb: reset with master read 1 outstanding'):
            problems.append('the reset did not come while the first master read was outstanding')
        before = slave_runs(case_dir)[-2][0]
        if not before or before[-1][0] != 'r':
            problems.append(f'the slave saw {before} before the reset, expected a read last')
        return problems

    return Case(prog, traffic=TRAFFIC, sim_check=sim_check,
                plusargs=RESET_PLUSARGS + ['+reset_on_read=1'])
