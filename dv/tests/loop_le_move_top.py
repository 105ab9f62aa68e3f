from dv.model import isa
from dv.tests.common import Case, backedge_counts, const, emit, finish, flow_problems, \
    itcm_old_arg, nops, place_versions, program, rewrite_count_problems, trace, wait_loop, \
    wrapped_branch, zero_backedge_arg

OUTER_START = 0x30   # bytes below the top, nested case
SINGLE_START = 0x40  # bytes below the top, single cases


def nested_words(top):
    """LOOPI 1 of 21 packets a0 to a20 from OUTER_START below the top to 0x20,
    with LOOPI 0 over a5 to a9 below the top. In the second outer pass a5
    moves LE0 to a8. In the first outer pass a10 branches over a14, so that
    slot 14 holds a15 when the second pass leaves the inner loop."""
    start = top - OUTER_START
    a = [(start + 4 * k) % top for k in range(26)]
    words = {start - 12: isa.loopi(1, 3, 20, 4), start - 8: isa.nop(), start - 4: isa.nop()}
    for k in range(26):
        words[a[k]] = isa.addi(5 + k % 4, 5 + k % 4, 1)
    words[a[0]] = isa.cmpi(1, 24, 1, 'eq')
    words[a[1]] = isa.cmpi(2, 24, 0, 'eq')
    words[a[2]] = isa.loopi(0, 3, 4, 3)
    words[a[3]] = isa.addi(24, 24, 1)
    words[a[5]] = isa.mvc_to('le0', 25, g=('p', 1))
    words[a[10]] = wrapped_branch(a[10], a[15], top, g=('p', 2))
    words[a[22]] = isa.br(17)
    for k in (23, 24, 25):
        words[a[k]] = isa.nop()
    return words, a


def single_words(top):
    """LOOP 0 over b0 to b13 (setup at 0x50 below the top, guarded by !p6) or
    b0 to b20 (setup at 0x4c below, guarded by p6), from SINGLE_START below
    the top. In the second pass b2 moves LE0 to r25. In the first pass b4
    branches over b8 and b9 when r27 is 0."""
    start = top - SINGLE_START
    b = [(start + 4 * k) % top for k in range(26)]
    words = {start - 16: isa.loop(0, 4, 13, 23, g=('!p', 6)),
             start - 12: isa.loop(0, 3, 20, 23, g=('p', 6)),
             start - 8: isa.nop(), start - 4: isa.nop()}
    for k in range(26):
        words[b[k]] = isa.addi(5 + k % 4, 5 + k % 4, 1)
    words[b[0]] = isa.cmpi(1, 24, 1, 'eq')
    words[b[1]] = isa.cmp(2, 24, 27, 'eq')
    words[b[2]] = isa.mvc_to('le0', 25, g=('p', 1))
    words[b[3]] = isa.addi(24, 24, 1)
    words[b[4]] = wrapped_branch(b[4], b[10], top, g=('p', 2))
    words[b[22]] = isa.br(17)
    for k in (23, 24, 25):
        words[b[k]] = isa.nop()
    return words, b


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    labels = prog.labels

    # CODE AT THE TOP
    # The nested case runs from the loaded words, and the DMA writes the
    # single cases over them during a halt.
    nested, a = nested_words(top)
    single, b = single_words(top)
    here = prog.addr
    loaded, patches = place_versions(prog, top, nested, single)
    prog.at(here)

    # CASES
    # (name, entry, LE0 moved to, r27, p6, back-edges, exits)
    cases = [
        ('nested', a[0] - 12, a[8], -1, 0,
         [((a[8], a[5]), 2), ((a[9], a[5]), 6), ((a[20], a[0]), 3)],
         [((a[8], a[9]), 1), ((a[9], a[10]), 3), ((a[20], a[21]), 1)]),
        ('earlier', b[0] - 12, b[7], 0, 1,
         [((b[20], b[0]), 1), ((b[7], b[0]), 2)], [((b[7], b[8]), 1)]),
        ('later', b[0] - 16, b[20], -1, 0,
         [((b[13], b[0]), 1), ((b[20], b[0]), 2)], [((b[20], b[21]), 1)]),
    ]
    emit(prog, isa.movk(23, 4))
    for name, entry, moved, flag, long_setup, _, _ in cases:
        if name == 'earlier':
            wait_loop(prog, 100)
            for index in range(len(patches)):
                prog.label(f'patch_{index}')
                nops(prog, 8)
        emit(prog, isa.movk(24, 0))
        emit(prog, isa.movk(26, long_setup))
        emit(prog, isa.cmpi(6, 26, 1, 'eq'))
        emit(prog, isa.movk(27, flag))
        const(prog, 25, moved)
        const(prog, 16, entry)
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(17, labels[f'{name}_back']), f'movk {name}'))
        emit(prog, isa.br(16))
        nops(prog, 3)
        prog.label(f'{name}_back')
        for register, cr in enumerate(('lc0', 'ls0', 'le0', 'lc1', 'ls1', 'le1'), 10):
            emit(prog, isa.mvc_from(register, cr))
    finish(prog)

    halt = '+halt_at=' + ','.join(f'{labels[f"patch_{index}"]:x}:1:0:{address:x}:{size:x}'
                                  for index, (address, size) in enumerate(patches))
    nested_region = {(a[0] + 4 * k) % top: k for k in range(-3, 26)}
    single_region = {(b[0] + 4 * k) % top: k for k in range(-4, 26)}
    edges = sorted({pair for case in cases for pair, _ in case[5]})

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(patches))
        events = trace(case_dir)
        bounds = [0] + [next((cycle for cycle, kind, _, pc in events
                              if kind == 'commit' and pc == labels[label]), 0)
                        for label in ('patch_0', 'earlier_back')] + [float('inf')]
        for index, (name, _, _, _, _, backedges, exits) in enumerate(cases):
            part = [event for event in events if bounds[index] <= event[0] < bounds[index + 1]]
            found = flow_problems(part, nested_region if name == 'nested' else single_region,
                                  edges)
            if found:
                problems.append(f'{name}: {len(found)} slow steps, the first {found[0]}')
            wanted = backedges + exits
            counts = backedge_counts(part, [pair for pair, _ in wanted])
            for (source, target), least in wanted:
                if counts[(source, target)] < least:
                    problems.append(f'{name}: {source:08x} to {target:08x} seen '
                                    f'{counts[(source, target)]} times, expected {least}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[itcm_old_arg(loaded), halt, zero_backedge_arg(edges), '+commit_trace'])
