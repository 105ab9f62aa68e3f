from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_rewrite_arg, line_bytes, log_events, \
    loop_pairs, nops, program, rewrite_count_problems, skipping_handler, zero_backedge_arg

# (head, inner, tail) packet counts of the outer body; the head ends with
# the inner setup and two packets after it
SHAPES = {'big': (13, 16, 10), 'fit': (6, 8, 6)}
INNER_COUNT = 3
TRIGGERS = (('i', 2, 1), ('i', 2, INNER_COUNT + 1), ('o', 4, 1), ('t', 1, 1))
WRITTEN = (('o', 0), ('i', 1), ('t', 3))


def build(params):
    prog = program(params)
    line = line_bytes(params)
    skipping_handler(prog, params)
    rewrites = []
    faults = []

    # LOOP1 holds LOOP0 in its body, and the two bodies count together: the
    # inner start takes the slot after the head, and each inner back-edge
    # returns to it. The DMA rewrites a line of either while they run. The
    # big shape takes 39 slots and must fault on the fourth tail packet of
    # the first outer pass, the 33rd slot, so it has no second outer pass to
    # write in. The fit shape must not fault at all.
    for shape, (head, inner, tail) in SHAPES.items():
        for part, index, seen in TRIGGERS:
            if shape == 'big' and seen > INNER_COUNT:
                continue
            for written in WRITTEN:
                name = f'{shape}_{part}{index}_{seen}_{written[0]}{written[1]}'
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
                align(prog)
                emit(prog, isa.loopi(1, f'{name}_o0', f'{name}_t{tail - 1}', 2))
                nops(prog, 2)
                for k in range(head):
                    prog.label(f'{name}_o{k}')
                    if k == head - 3:
                        emit(prog, isa.loopi(0, f'{name}_i0', f'{name}_i{inner - 1}',
                                             INNER_COUNT))
                    else:
                        emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
                for k in range(inner):
                    prog.label(f'{name}_i{k}')
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
                for k in range(tail):
                    prog.label(f'{name}_t{k}')
                    emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
                prog.label(f'{name}_after')
                emit(prog, isa.mvc_from(6, 'lc1'))
                rewrites.append((f'{name}_{part}{index}', seen,
                                 f'{name}_{written[0]}{written[1]}'))
                if shape == 'big':
                    faults.append(f'{name}_t3')
    finish(prog)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], seen, labels[written] // line * line, line)
                               for trigger, seen, written in rewrites)

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        raised = [(cause, pc) for _, cause, pc in log_events(case_dir, 'X')]
        expected = [(5, labels[label]) for label in faults]
        if raised != expected:
            problems.append(f'exceptions {[(c, hex(p)) for c, p in raised]}, '
                            f'expected cause 5 at {[hex(p) for _, p in expected]}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(loop_pairs(prog, params))])
