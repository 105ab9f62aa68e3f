from dv.model import isa
from dv.tests.common import Case, address_list, emit, finish, irq_script, log_events, nops, \
    program, vector_entry

COUNT = 24
SHAPES = [(1, 0), (1, 3), (2, 2), (2, 3), (3, 1), (4, 0), (5, 3), (7, 1)]  # body packets, pad


def build(params):
    prog = program(params)
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    pairs = []
    raises = []
    for index, (size, pad) in enumerate(SHAPES):
        name = f'single{index}'
        prog.line()
        nops(prog, pad)
        emit(prog, isa.loopi(0, name, f'{name}_end', COUNT))
        nops(prog, 2)
        prog.label(name)
        for k in range(size):
            if k == size - 1:
                prog.label(f'{name}_end')
            emit(prog, isa.addi(2 + k % 8, 2 + k % 8, 1))
        emit(prog, isa.addi(11, 11, 1))
        pairs.append((f'{name}_end', name))
        raises.append((name, 3 * size + 6))

    # nested bodies with the outer end right after the inner one
    for index, (size, pad) in enumerate([(1, 1), (2, 0), (3, 2)]):
        name = f'nest{index}'
        prog.line()
        nops(prog, pad)
        emit(prog, isa.loopi(1, f'{name}_outer', f'{name}_outer_end', 8))
        nops(prog, 2)
        prog.label(f'{name}_outer')
        emit(prog, isa.loopi(0, f'{name}_inner', f'{name}_inner_end', 5))
        nops(prog, 2)
        prog.label(f'{name}_inner')
        for k in range(size):
            if k == size - 1:
                prog.label(f'{name}_inner_end')
            emit(prog, isa.addi(2 + k % 8, 2 + k % 8, 1))
        prog.label(f'{name}_outer_end')
        emit(prog, isa.addi(12, 12, 1))
        pairs += [(f'{name}_inner_end', f'{name}_inner'), (f'{name}_outer_end', f'{name}_outer')]
        raises.append((f'{name}_outer', 20))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[start], 0, 0, 0, high, 0, 0) for start, high in raises])
    edges = address_list('zero_backedge', *[(labels[end], labels[start]) for end, start in pairs])

    def sim_check(case_dir, result, params):
        returns = [pc for _, _, pc in log_events(case_dir, 'I')]
        if len(returns) < 20:
            return [f'only {len(returns)} interrupts were taken']
        return []

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[edges, script, '+ack_check', '+irq_wait_max=3000', '+commit_trace'])
