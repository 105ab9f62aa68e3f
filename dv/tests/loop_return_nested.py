from dv.model import isa
from dv.tests.common import NMI_LINE, Case, align, backedge_problems, const, emit, finish, \
    irq_script, nops, program, read_words, trace, vector_entry

LOG = 0x3000
OUTER = 3
INNER = 3
AIM = 3  # packets from the raising one to the take; the log shows where each entry landed
SHAPES = [(1, 0), (1, 1), (3, 0), (2, 2)]  # inner body packets, outer packets after the inner end
GIE, PGIE = 1, 2


def handler_loop(prog, name, loop, count, body):
    emit(prog, isa.loopi(loop, name, f'{name}_end', count))
    nops(prog, 2)
    prog.label(name)
    for k in range(body):
        if k == body - 1:
            prog.label(f'{name}_end')
        emit(prog, isa.addi(24 + k, 24 + k, 1))


def build(params):
    prog = program(params)
    for entry, label in ((0, 'nmi_handler'), (1, 'irq0_handler'), (2, 'irq1_handler')):
        vector_entry(prog, params, entry, label)
    here = prog.addr
    prog.at(0x800)

    # irq 1 logs where it landed, opens GIE for a nested irq 0 or NMI while
    # its own LOOP0 runs, and restores LOOP0 and IRP before RETI.
    prog.label('irq1_handler')
    emit(prog, isa.mvc_from(20, 'irp'))
    emit(prog, isa.mvc_from(21, 'lc0'))
    emit(prog, isa.mvc_from(22, 'lc1'))
    emit(prog, isa.st(20, 18, 1, pi=True))
    emit(prog, isa.st(21, 18, 1, pi=True))
    emit(prog, isa.st(22, 18, 1, pi=True))
    emit(prog, isa.mvc_from(23, 'ls0'))
    emit(prog, isa.mvc_from(19, 'le0'))
    emit(prog, isa.movk(17, GIE | PGIE))
    prog.label('irq1_open')
    emit(prog, isa.mvc_to('csr', 17))
    handler_loop(prog, 'irq1_loop', 0, 8, 2)
    emit(prog, isa.movk(17, PGIE))
    emit(prog, isa.mvc_to('csr', 17))
    emit(prog, isa.mvc_to('lc0', 21))
    emit(prog, isa.mvc_to('ls0', 23))
    emit(prog, isa.mvc_to('le0', 19))
    emit(prog, isa.mvc_to('irp', 20))
    emit(prog, isa.reti())
    nops(prog, 3)

    # the nested handlers run the other loop, or the same one after saving it
    prog.label('irq0_handler')
    emit(prog, isa.mvc_from(28, 'lc1'))
    emit(prog, isa.mvc_from(29, 'ls1'))
    emit(prog, isa.mvc_from(30, 'le1'))
    handler_loop(prog, 'irq0_loop', 1, 4, 1)
    emit(prog, isa.mvc_to('lc1', 28))
    emit(prog, isa.mvc_to('ls1', 29))
    emit(prog, isa.mvc_to('le1', 30))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.label('nmi_handler')
    emit(prog, isa.mvc_from(28, 'lc0'))
    emit(prog, isa.mvc_from(29, 'ls0'))
    emit(prog, isa.mvc_from(30, 'le0'))
    handler_loop(prog, 'nmi_loop', 0, 3, 3)
    emit(prog, isa.mvc_to('lc0', 28))
    emit(prog, isa.mvc_to('ls0', 29))
    emit(prog, isa.mvc_to('le0', 30))
    emit(prog, isa.retn())
    nops(prog, 3)
    prog.at(here)

    const(prog, 18, LOG)
    emit(prog, isa.movk(1, 3))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, GIE))
    emit(prog, isa.mvc_to('csr', 2))

    # Nested loops, each block with one irq 1 aimed at a packet of the last
    # two outer passes.
    edges = [('irq1_loop_end', 'irq1_loop'), ('irq0_loop_end', 'irq0_loop'),
             ('nmi_loop_end', 'nmi_loop')]
    raises = []
    blocks = []
    for shape, (body, extra) in enumerate(SHAPES):
        length = 3 + INNER * body + extra
        for offset in range(length, 3 * length + 1):
            name = f's{shape}_{offset}'
            align(prog)
            nops(prog, offset % 3)
            emit(prog, isa.loopi(1, f'{name}_outer', f'{name}_outer_end', OUTER))
            nops(prog, 2)
            prog.label(f'{name}_outer')
            emit(prog, isa.loopi(0, f'{name}_inner', f'{name}_inner_end', INNER))
            nops(prog, 2)
            prog.label(f'{name}_inner')
            for k in range(body):
                if k == body - 1:
                    prog.label(f'{name}_inner_end')
                if k == body - 1 and extra == 0:
                    prog.label(f'{name}_outer_end')
                emit(prog, isa.addi(3 + k, 3 + k, 1))
            for k in range(extra):
                if k == extra - 1:
                    prog.label(f'{name}_outer_end')
                emit(prog, isa.addi(7 + k, 7 + k, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.addi(9, 9, 1))
            emit(prog, isa.addi(9, 9, 1))
            edges += [(f'{name}_inner_end', f'{name}_inner'),
                      (f'{name}_outer_end', f'{name}_outer')]
            raises.append((f'{name}_outer', 1, 1, offset - AIM))
            blocks.append(name)
    finish(prog)

    labels = prog.labels
    # each irq 1 entry is interrupted once, by irq 0 and the NMI in turn
    nested = [(labels['irq1_open'], index + 1, NMI_LINE if index % 2 else 0, 1 + index % 5,
               1 + index % 5, 0, 0) for index in range(len(blocks))]
    script = irq_script(*[(labels[pc], count, line, max(delay, 0), max(delay, 0), 0, 0)
                          for pc, count, line, delay in raises], *nested)

    def landed(dtcm):
        """(return address, LC0, LC1) that irq 1 saw at each entry."""
        entries = read_words(dtcm, LOG, 3 * len(raises))
        return [tuple(entries[3 * k:3 * k + 3]) for k in range(len(raises))]

    def coverage(dtcm):
        problems = []
        seen = set()
        for resume, inner_count, outer_count in landed(dtcm):
            for shape, (body, extra) in enumerate(SHAPES):
                names = [name for name in blocks if name.startswith(f's{shape}_')]
                inner = any(labels[f'{name}_inner'] <= resume <= labels[f'{name}_inner_end']
                            for name in names)
                tail = any(labels[f'{name}_inner_end'] < resume <= labels[f'{name}_outer_end']
                           for name in names)
                if inner and inner_count == 1:
                    seen.add((shape, 'last inner', outer_count == 1))
                if tail and outer_count == 1:
                    seen.add((shape, 'outer tail', True))
        for shape, (body, extra) in enumerate(SHAPES):
            wanted = [(shape, 'last inner', True), (shape, 'last inner', False)]
            wanted += [(shape, 'outer tail', True)] if extra else []
            problems += [f'shape {shape}: no return into the {what} pass'
                         f'{" of the last outer pass" if last else ""}'
                         for _, what, last in [w for w in wanted if w not in seen]]
        return problems

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        pairs = {(labels[end], labels[start]) for end, start in edges}
        found, taken = backedge_problems(events, pairs)
        problems = coverage(result.dtcm) + found
        takes = [(line, pc) for _, kind, line, pc in events if kind == 'take']
        in_handler = [line for line, pc in takes if pc >= 0x800 and pc < 0x1000]
        if NMI_LINE not in in_handler or 0 not in in_handler:
            problems.append('the irq 1 handler was not interrupted by both irq 0 and the NMI')
        for end, start in edges:
            if (labels[end], labels[start]) not in taken:
                problems.append(f'back-edge {end} to {start} never taken')
        return problems[:12]

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+commit_trace', '+ack_check', '+irq_wait_max=5000'])
