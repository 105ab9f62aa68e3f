from dv.model import isa
from dv.tests.common import SCRATCH_V, Case, align, backedge_problems, const, emit, finish, \
    irq_script, nops, program, trace, vector_entry
from dv.tests.loop_exit_refetch import exit_problems

VECTOR_BASE = 0x5000
OUTER = 4
INNER = 3
LOOP_REGISTERS = ('lc0', 'ls0', 'le0', 'lc1', 'ls1', 'le1')
# inner body packets, outer packets after the inner end, wide packets, pad
SHAPES = [(1, 1, False, 0), (2, 1, False, 1), (1, 2, True, 1), (3, 2, True, 2), (2, 3, True, 3)]


def build(params):
    prog = program(params)
    ops = params['issue_w']
    vbytes = params['vlen'] // 8

    def wide():
        """A whole-line packet, so that packets cross line boundaries wherever the pad is not 0."""
        packet = [isa.addi(3, 3, 1), isa.nop(), isa.vext(26, 14, 3, 2),
                  isa.vbcst(SCRATCH_V, 3, 'i32')]
        if ops == 8:
            packet[1:1] = [isa.addi(4, 4, 1)]
            packet += [isa.vmacs(7, 14, 3, ow=True), isa.vld(12, 10, 0), isa.vld(13, 11, 0)]
        return packet

    # The handler runs LOOP0 and LOOP1 of its own, so after the return neither
    # body is held and fetch follows the back-edges until they are captured.
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    for k, register in enumerate(LOOP_REGISTERS):
        emit(prog, isa.mvc_from(20 + k, register))
    for loop in (0, 1):
        name = f'handler{loop}'
        emit(prog, isa.loopi(loop, name, f'{name}_end', 3))
        nops(prog, 2)
        prog.label(name)
        emit(prog, isa.addi(27, 27, 1))
        prog.label(f'{name}_end')
        emit(prog, isa.addi(28, 28, 1))
    for k, register in enumerate(LOOP_REGISTERS):
        emit(prog, isa.mvc_to(register, 20 + k))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    const(prog, 10, VECTOR_BASE)
    const(prog, 11, VECTOR_BASE + vbytes)
    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    edges, exits, raises = [], [], []
    for index, (inner, tail, spans, pad) in enumerate(SHAPES):
        for late in range(INNER * OUTER - 4, INNER * OUTER):
            name = f'nest{index}_{late}'

            def packet(k):
                emit(prog, *(wide() if spans else [isa.addi(5 + k % 4, 5 + k % 4, 1)]))

            align(prog)
            nops(prog, pad)
            emit(prog, isa.loopi(1, f'{name}_outer', f'{name}_outer_end', OUTER))
            nops(prog, 2)
            prog.label(f'{name}_outer')
            emit(prog, isa.loopi(0, f'{name}_inner', f'{name}_inner_end', INNER))
            nops(prog, 2)
            prog.label(f'{name}_inner')
            for k in range(inner):
                if k == inner - 1:
                    prog.label(f'{name}_inner_end')
                packet(k)
            prog.label(f'{name}_tail')
            for k in range(tail):
                if k == tail - 1:
                    prog.label(f'{name}_outer_end')
                packet(k)
            prog.label(f'{name}_exit')
            packet(0)
            emit(prog, isa.addi(9, 9, 1))
            edges += [(f'{name}_inner_end', f'{name}_inner'),
                      (f'{name}_outer_end', f'{name}_outer')]
            exits += [(f'{name}_inner_end', f'{name}_tail'), (f'{name}_outer_end', f'{name}_exit')]
            raises.append((f'{name}_inner_end', late))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[end], late, 0, 0, 0, 0, 0) for end, late in raises])

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        problems, measured = exit_problems(events, labels, exits)
        pairs = {(labels[end], labels[start]) for end, start in edges}
        found, seen = backedge_problems(events, pairs)
        problems += found

        # After each return, the next outer back-edge must have been timed.
        outer = {labels[start]: labels[end] for end, start in edges if end.endswith('outer_end')}
        followed = 0
        for index, (_, kind, _, _) in enumerate(events):
            if kind != 'take':
                continue
            after = [pc for _, what, _, pc in events[index + 1:index + 200] if what == 'commit']
            for previous, pc in zip(after, after[1:]):
                if outer.get(pc) == previous:
                    followed += 1
                    break
        if followed < len(raises) // 2:
            problems.append(f'only {followed} returns were followed by an outer back-edge')
        for index in range(len(SHAPES)):
            if not any(name.startswith(f'nest{index}_') and name.endswith('_exit')
                       for name in measured):
                problems.append(f'no outer loop exit of shape {index} was measured')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
