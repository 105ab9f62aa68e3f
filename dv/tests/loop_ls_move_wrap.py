from dv.model import isa
from dv.tests.common import Case, backedge_counts, const, emit, finish, flow_problems, \
    itcm_old_arg, nops, place_versions, program, rewrite_count_problems, trace, wait_loop, \
    wrapped_branch, zero_backedge_arg

COUNT = 6
WRAPPED_START = 0x30  # bytes below the top
MOVED_START = 0x10    # bytes below the top, the linear case
AWAY = 0x400          # branch target outside both bodies


def unwrap_words(top):
    """LOOPI 0 over u0 to u16, from WRAPPED_START below the top to 0x10. In the
    second pass u2 moves LS0 to 0, 14 packets before the end."""
    start = top - WRAPPED_START
    u = [(start + 4 * k) % top for k in range(22)]
    words = {start - 12: isa.loopi(0, 3, 16, COUNT), start - 8: isa.nop(), start - 4: isa.nop()}
    for k in range(22):
        words[u[k]] = isa.addi(5 + k % 4, 5 + k % 4, 1)
    words[u[0]] = isa.cmpi(1, 24, 1, 'eq')
    words[u[1]] = isa.addi(24, 24, 1)
    words[u[2]] = isa.mvc_to('ls0', 2, g=('p', 1))
    words[u[18]] = isa.br(17)
    for k in (19, 20, 21):
        words[u[k]] = isa.nop()
    return words, u


def wrap_words(top):
    """LOOPI 0 over w0 to w11 from address 0, set up 0x20 below the top. In the
    second pass w3 moves LS0 to MOVED_START below the top, and w5 branches to
    AWAY when r27 is 2. The branch comes back to w9."""
    w = [4 * k for k in range(16)]
    setup = top - 0x20
    words = {setup: isa.loopi(0, 8, 11, COUNT)}
    for address in range(setup + 4, top, 4):
        words[address] = isa.addi(10, 10, 1)
    for k in range(16):
        words[w[k]] = isa.addi(5 + k % 4, 5 + k % 4, 1)
    words[w[0]] = isa.addi(24, 24, 1)
    words[w[1]] = isa.cmpi(1, 24, 2, 'eq')
    words[w[2]] = isa.cmp(3, 24, 27, 'eq')
    words[w[3]] = isa.mvc_to('ls0', 2, g=('p', 1))
    words[w[5]] = wrapped_branch(w[5], AWAY, top, g=('p', 3))
    words[w[13]] = isa.br(17)
    for k in (14, 15):
        words[w[k]] = isa.nop()
    words[AWAY] = isa.addi(9, 9, 1)
    words[AWAY + 4] = isa.addi(9, 9, 1)
    words[AWAY + 8] = wrapped_branch(AWAY + 8, w[9], top)
    for k in (3, 4, 5):
        words[AWAY + 4 * k] = isa.addi(9, 9, 1)
    words[4 * 16] = isa.nop()
    return words, w


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    labels = prog.labels

    # CODE AT THE TOP
    # The wrapped body runs from the loaded words, and the DMA writes the
    # linear one over them during a halt.
    unwrap, u = unwrap_words(top)
    wrap, w = wrap_words(top)
    here = prog.addr
    loaded, patches = place_versions(prog, top, unwrap, wrap)
    prog.at(here)

    # CASES
    # (name, entry, new LS0, r27, back-edges, exit)
    moved = top - MOVED_START
    cases = [
        ('unwrap', u[0] - 12, 0, 0, [((u[16], u[0]), 1), ((u[16], u[12]), COUNT - 2)],
         (u[16], u[17])),
        ('wrap', top - 0x20, moved, 0, [((w[11], w[0]), 1), ((w[11], moved), COUNT - 2)],
         (w[11], w[12])),
        ('wrap_branch', top - 0x20, moved, 2, [((w[11], w[0]), 1), ((w[11], moved), COUNT - 2)],
         (w[11], w[12])),
    ]
    for name, entry, start, flag, _, _ in cases:
        if name == 'wrap':
            wait_loop(prog, 100)
            for index in range(len(patches)):
                prog.label(f'patch_{index}')
                nops(prog, 8)
        emit(prog, isa.movk(24, 0))
        emit(prog, isa.movk(27, flag))
        const(prog, 2, start)
        const(prog, 16, entry)
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(17, labels[f'{name}_back']), f'movk {name}'))
        emit(prog, isa.br(16))
        nops(prog, 3)
        prog.label(f'{name}_back')
        for register, cr in enumerate(('lc0', 'ls0', 'le0'), 10):
            emit(prog, isa.mvc_from(register, cr))
    finish(prog)

    halt = '+halt_at=' + ','.join(f'{labels[f"patch_{index}"]:x}:1:0:{address:x}:{size:x}'
                                  for index, (address, size) in enumerate(patches))
    regions = {'unwrap': {(u[0] + 4 * k) % top: k for k in range(-3, 22)},
               'wrap': {(top - 0x20 + 4 * k) % top: k for k in range(24)}}
    edges = sorted({pair for case in cases for pair, _ in case[4]})

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(patches))
        events = trace(case_dir)
        bounds = [0] + [next((cycle for cycle, kind, _, pc in events
                              if kind == 'commit' and pc == labels[label]), 0)
                        for label in ('patch_0', 'wrap_back')] + [float('inf')]
        for index, (name, _, _, flag, backedges, exit_pair) in enumerate(cases):
            part = [event for event in events if bounds[index] <= event[0] < bounds[index + 1]]
            found = flow_problems(part, regions[name.split('_')[0]], edges)
            if found:
                problems.append(f'{name}: {len(found)} slow steps, the first {found[0]}')
            wanted = backedges + [(exit_pair, 1)]
            counts = backedge_counts(part, [pair for pair, _ in wanted])
            for (source, target), least in wanted:
                if counts[(source, target)] < least:
                    problems.append(f'{name}: {source:08x} to {target:08x} seen '
                                    f'{counts[(source, target)]} times, expected {least}')
            away = sum(1 for _, kind, _, pc in part if kind == 'commit' and pc == AWAY)
            if away != (1 if flag else 0):
                problems.append(f'{name}: the branch target ran {away} times')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[itcm_old_arg(loaded), halt, zero_backedge_arg(edges), '+commit_trace'])
