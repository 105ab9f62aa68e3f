from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program, read_words, vector_entry

LOG = 0x3000
BUS = 0x80000000
BUS_ERROR_BASE = 0x90000000
DOUBLE_FAULT = 15


def build(params):
    prog = program(params)
    vector_entry(prog, params, 17, 'exception_handler')
    here = prog.addr
    prog.at(0x800)

    # A bus error inside the handler is a double fault. The testbench closes
    # the error window and restarts the core, which runs the load again and
    # reports ECAUSE on the master port.
    prog.label('exception_handler')
    emit(prog, isa.mvc_from(26, 'ecause'))
    emit(prog, isa.st(26, 18, 1, pi=True))
    prog.label('double')
    emit(prog, isa.ld(27, 8, 0))
    emit(prog, isa.mvc_from(25, 'ecause'))
    emit(prog, isa.st(25, 12, 0))
    emit(prog, isa.mvc_to('epc', 29))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)

    const(prog, 18, LOG)
    const(prog, 8, BUS_ERROR_BASE + 0x40)
    const(prog, 12, BUS + 0x100)
    emit(prog, isa.movk(7, 0x503))
    resume = isa.Ref(lambda address, labels: isa.movk(29, labels['after_fault']), 'movk')
    prog.emit(isa.packet([resume]))
    emit(prog, isa.ld(6, 7, 0))
    prog.label('after_fault')
    emit(prog, isa.addi(6, 6, 1))
    finish(prog)
    labels = prog.labels

    def check(dtcm, params):
        found = read_words(dtcm, LOG, 1)
        return [] if found == [3] else [f'ECAUSE {found[0]} in the handler, expected 3']

    def sim_check(case_dir, result, params):
        path = case_dir / 'axi.log'
        lines = path.read_text().splitlines() if path.is_file() else []
        reads = [line for line in lines if line.startswith(f'AR {BUS_ERROR_BASE + 0x40:08x}')]
        writes = [line.split() for line in lines if line.startswith('W ')]
        problems = []
        if len(reads) != 2:
            problems.append(f'the faulting load reached the slave {len(reads)} times, expected 2')
        if len(writes) != 1:
            return problems + [f'{len(writes)} stores after the restart, expected 1']
        data = int(writes[0][5], 16) >> (8 * ((BUS + 0x100) % 8)) & 0xFFFFFFFF
        if data != DOUBLE_FAULT:
            problems.append(f'ECAUSE after the restart is {data}, expected {DOUBLE_FAULT}')
        if result.log[-1].split()[1:] != ['X', str(DOUBLE_FAULT), f'{labels["double"]:08x}']:
            problems.append(f'the model ends with {result.log[-1]}')
        return problems

    return Case(prog, end='double fault', check=check, sim_check=sim_check,
                axi_error=(BUS_ERROR_BASE, 0x1000, 2),
                plusargs=['+double_fault', '+ack_check'])
