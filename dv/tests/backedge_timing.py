from dv.model import isa
from dv.tests.common import Case, address_list, emit, finish, irq_script, log_events, nops, \
    program, sim_lines, vector_entry, wait_loop


def build(params):
    prog = program(params)
    pairs = []

    def counted_loop(n, name, count, body, start=None):
        """LOOPn at the minimum setup distance over body packets; the last one ends it."""
        emit(prog, isa.loopi(n, start or name, f'{name}_end', count))
        nops(prog, 2)
        prog.label(name)
        for k, ops in enumerate(body):
            if k == len(body) - 1:
                prog.label(f'{name}_end')
            emit(prog, *ops)
        pairs.append((f'{name}_end', start or name))

    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.mvc_from(20, 'lc0'))
    emit(prog, isa.mvc_from(21, 'ls0'))
    emit(prog, isa.mvc_from(22, 'le0'))
    counted_loop(0, 'handler', 6, [[isa.addi(23, 23, 1)]])
    emit(prog, isa.mvc_to('lc0', 20))
    emit(prog, isa.mvc_to('ls0', 21))
    emit(prog, isa.mvc_to('le0', 22))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # one-packet body
    counted_loop(0, 'single', 20, [[isa.addi(2, 2, 1)]])

    # nested one-packet bodies ending on one packet, the inner setup at the
    # minimum distance in every outer pass
    emit(prog, isa.loopi(1, 'outer', 'nest_end', 5))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.loopi(0, 'nest_end', 'nest_end', 4))
    nops(prog, 2)
    prog.label('nest_end')
    emit(prog, isa.addi(3, 3, 1))
    pairs += [('nest_end', 'nest_end'), ('nest_end', 'outer')]

    # nested three-packet bodies
    emit(prog, isa.loopi(1, 'outer3', 'nest3_end', 4))
    nops(prog, 2)
    prog.label('outer3')
    emit(prog, isa.loopi(0, 'inner3', 'nest3_end', 3))
    nops(prog, 2)
    prog.label('inner3')
    emit(prog, isa.addi(4, 4, 1))
    emit(prog, isa.addi(5, 5, 1))
    prog.label('nest3_end')
    emit(prog, isa.addi(6, 6, 1))
    pairs += [('nest3_end', 'inner3'), ('nest3_end', 'outer3')]

    # back-edges after the return from a handler that used LOOP0
    counted_loop(0, 'interrupted', 100, [[isa.addi(7, 7, 1)], [isa.addi(8, 8, 1)]])

    # The DMA rewrites the measured loops with their own code while a wait
    # loop runs, and then while the loop itself runs.
    prog.label('before_rewrite')
    emit(prog, isa.nop())
    wait_loop(prog, 127)
    prog.line()
    prog.label('rewritten')
    counted_loop(0, 'after_rewrite', 30, [[isa.addi(9, 9, 1)], [isa.addi(10, 10, 1)]])
    counted_loop(0, 'during_rewrite', 120, [[isa.addi(11, 11, 1)], [isa.addi(12, 12, 1)],
                                            [isa.addi(13, 13, 1)]])
    prog.label('rewritten_end')
    finish(prog)

    labels = prog.labels
    span = (labels['rewritten_end'] - labels['rewritten'] + 15) // 16 * 16
    rewrites = '+itcm_rewrite=' + ','.join([
        f'{labels["before_rewrite"]:x}:1:{labels["rewritten"]:x}:{span:x}',
        f'{labels["during_rewrite"]:x}:10:{labels["rewritten"]:x}:{span:x}'])
    script = irq_script((labels['interrupted'], 10, 0, 0, 0, 0, 0))
    edges = address_list('zero_backedge', *[(labels[end], labels[start]) for end, start in pairs])

    def sim_check(case_dir, result, params):
        problems = []
        counts = {}
        for line in sim_lines(case_dir, 'tb control: back-edge'):
            fields = line.split()
            counts[(int(fields[3], 16), int(fields[5], 16))] = int(fields[7])
        for end, start in pairs:
            if counts.get((labels[end], labels[start]), 0) == 0:
                problems.append(f'no back-edge {end} to {start} was measured')
        if len(sim_lines(case_dir, 'tb control: ITCM rewrite')) != 2:
            problems.append('the ITCM rewrites did not both run')
        returns = [pc for _, _, pc in log_events(case_dir, 'I')]
        if not any(labels['interrupted'] <= pc <= labels['interrupted_end'] for pc in returns):
            problems.append('the irq did not hit the interrupted loop')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[edges, rewrites, script, '+ack_check', '+irq_wait_max=3000'])
