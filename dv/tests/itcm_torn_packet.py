from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, irq_script, itcm_old_arg, \
    itcm_rewrite_arg, line_bytes, model_run, nops, pin_cycles, program, rewrite_count_problems, \
    sim_lines, trace

OLD_STEP, NEW_STEP = 1, 100
OLD_REG, NEW_REG = 21, 22     # sources that tell the two versions apart
STORE_BASE = 0x3000
GAP = 24                      # plain packets between two regions of one stream
BRANCH_GAP = 16
BRANCH_SWEEP = 32             # commits from the trigger to the branch target
IRQ_LINE = 0
IRQ_SWEEP = range(-8, 13)     # rewrite trigger against the raise, in commits
IRQ_SPAN = 48
IRQ_RAISE = 16
VECTOR_BASE = 0x400
HANDLER = 0x900


def torn_ops(k, version):
    """A 4-op packet of SALU, VALU, SLS and CTL ops whose every op differs
    between the versions, rotated so that another op crosses the boundary."""
    step, source = (OLD_STEP, OLD_REG) if version == 'old' else (NEW_STEP, NEW_REG)
    ops = [isa.addi(20, 20, step + k), isa.vbcst(15, source, 'i32'),
           isa.st(source, 12, k % 4), isa.mvc_from(23 + (version == 'new'), 'istp')]
    return ops[k % 4:] + ops[:k % 4]


def build(params):
    prog = program(params)
    line = line_bytes(params)
    line_ops = params['issue_w']
    olds = {}       # address -> (packet address, old word or label reference)
    regions = {}    # region name -> (shape, first address, bytes)

    def versioned(name, make):
        """Emits a packet of new words and keeps its old words."""
        prog.label(name)
        new, old = isa.packet(make('new')), isa.packet(make('old'))
        start = prog.emit(new)
        for k, word in enumerate(old):
            olds[start + 4 * k] = (start, word)
        return start

    # Two single-op packets, then 4-op packets at op offsets 2, 6, 10 and 14
    # of the region, so that each one crosses a 128-bit word boundary: inside
    # a line, from the first line into the next, and from the second into the
    # third, on the builds with 8 ops a line and with 4.
    def region(name, shape):
        align(prog)
        start = prog.addr
        prog.label(name)
        for k in range(2):
            versioned(f'{name}_s{k}', lambda v, k=k: [isa.addi(20, 20, (OLD_STEP if v == 'old'
                                                                       else NEW_STEP) + k)])
        for k in range(4):
            versioned(f'{name}_t{k}', lambda v, k=k: torn_ops(k, v))
        for k in range(2, 4):
            versioned(f'{name}_s{k}', lambda v, k=k: [isa.addi(20, 20, (OLD_STEP if v == 'old'
                                                                       else NEW_STEP) + k)])
        regions[name] = (shape, start, (prog.addr - start + line - 1) // line * line)

    const(prog, 12, STORE_BASE)
    const(prog, OLD_REG, 0x1111)
    const(prog, NEW_REG, 0x2222)

    # FALL-THROUGH
    # The regions follow one another in a straight stream, so fetch reads
    # them ahead of PA as the fetch buffer drains. The sweep of trigger
    # distances covers the eight lines that fetch can run ahead.
    through = range(1, 8 * line_ops + 12)
    for d in through:
        nops(prog, GAP)
        region(f'through_{d}', 'through')

    # REDIRECT
    # Each region is reached by a taken B, whose target F0 requests in the
    # commit cycle, and left by a B back to the stream. The regions lie after
    # the stream in reverse order, so that no region is read ahead of its
    # branch by a prefetch after the one before it.
    redirected = range(1, BRANCH_SWEEP + 1)
    for d in redirected:
        nops(prog, BRANCH_GAP)
        emit(prog, isa.b(f'redirect_{d}'))
        nops(prog, 3)
        prog.label(f'redirect_{d}_back')

    # VECTOR LINE
    # Every block moves ISTP, so that the handler's vector line is a line of
    # its own that still holds its loaded words. The vector line holds the
    # B to the handler and its three delay packets, which on the 8-op builds
    # take 1, 2, 2 and 3 ops, so that the second delay packet crosses the
    # 128-bit word boundary. The old and the new B go to different handlers.
    emit(prog, isa.movk(1, 1 << IRQ_LINE))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))
    vectors = []
    for block, offset in enumerate(IRQ_SWEEP):
        name = f'vector_{block}'
        istp = VECTOR_BASE + block * line
        emit(prog, isa.movk(1, istp))
        emit(prog, isa.mvc_to('istp', 1))
        nops(prog, 3)
        for k in range(IRQ_SPAN):
            prog.label(f'{name}_{k}')
            emit(prog, isa.addi(3, 3, 1))
        vectors.append((name, offset, istp + (IRQ_LINE + 1) * line))
    emit(prog, isa.movk(1, 0))
    emit(prog, isa.mvc_to('csr', 1))
    nops(prog, 3)
    finish(prog)

    align(prog)
    for _ in range(8):
        nops(prog, line_ops)
    for d in reversed(redirected):
        name = f'redirect_{d}'
        region(name, 'redirect')
        emit(prog, isa.b(f'{name}_back'))
        nops(prog, 3)
        align(prog)

    sizes = (1, 2, 2, 3) if line_ops == 8 else (1, 1, 1, 1)
    here = prog.addr
    for name, _, entry in vectors:
        prog.at(entry)
        prog.label(f'{name}_line')
        versioned(f'{name}_b', lambda v: [isa.b('handler_new' if v == 'new' else 'handler_old')])
        for k, size in enumerate(sizes[1:]):
            versioned(f'{name}_d{k}', lambda v, k=k, size=size: [
                isa.addi(5 + 2 * k + j, 5 + 2 * k + j, (OLD_STEP if v == 'old' else NEW_STEP) + j)
                if j < 2 else isa.vbcst(15, OLD_REG if v == 'old' else NEW_REG, 'i32')
                for j in range(size)])
        regions[name] = ('vector', entry, line)
    prog.at(HANDLER)
    for version, step in (('old', OLD_STEP), ('new', NEW_STEP)):
        prog.label(f'handler_{version}')
        emit(prog, isa.addi(27, 27, step))
        emit(prog, isa.reti())
        nops(prog, 3)
    prog.at(here)

    # TRIGGERS
    # The packet d commits ahead of a region starts its rewrite, counted in
    # the order the model runs the program.
    order = [int(fields[2], 16) for fields in map(str.split, model_run(prog, params).log)
             if fields[1] == '@']
    labels = prog.labels
    olds = {address: word.resolve(start, labels) if isinstance(word, isa.Ref) else word
            for address, (start, word) in olds.items()}
    rewrites = []
    for name, distance in [(f'through_{d}', d) for d in through] \
            + [(f'redirect_{d}', d) for d in redirected]:
        _, start, size = regions[name]
        at = order.index(start) - distance
        rewrites.append((order[at], order[:at + 1].count(order[at]), start, size))
    raises = []
    for name, offset, entry in vectors:
        raises.append((labels[f'{name}_{IRQ_RAISE}'], 1, IRQ_LINE, 0, 0, 0, 0))
        rewrites.append((labels[f'{name}_{IRQ_RAISE + offset}'], 1, entry, line))

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        if problems:
            return problems

        # Every rewrite must start at its own trigger, not behind another one.
        commits = {}
        for cycle, kind, _, pc in trace(case_dir):
            if kind == 'commit':
                commits.setdefault(pc, []).append(cycle)
        windows = [(int(text.split()[11]), int(text.split()[13]))
                   for text in sim_lines(case_dir, 'tb control: ITCM rewrite')]
        triggers = sorted((commits[pc][count - 1], address) for pc, count, address, _ in rewrites
                          if len(commits.get(pc, [])) >= count)
        for (cycle, address), (first, _) in zip(triggers, windows):
            if first > cycle + 1:
                problems.append(f'the rewrite at {address:08x} triggered in cycle {cycle} '
                                f'started in cycle {first}')

        # Each sweep must reach from regions that ran their loaded words to
        # regions that ran their new words.
        image = prog.image(params['itcm_bytes'])
        ran = {}
        pcs = {}
        for fields in map(str.split, (case_dir / 'rtl.log').read_text().splitlines()):
            if fields[1] == '@':
                pcs[fields[0]] = int(fields[2], 16)
            elif fields[1] == 'O':
                start = pcs[fields[0]]
                for k, word in enumerate(fields[2:]):
                    ran.setdefault(start + 4 * k, []).append(int(word, 16))
        seen = {}
        for name, (shape, start, size) in regions.items():
            words = [(address, word) for address in range(start, start + size, 4)
                     if address in olds for word in ran.get(address, [])[:1]]
            new = [int.from_bytes(image[address:address + 4], 'little') == word
                   for address, word in words]
            if not words:
                problems.append(f'{name}: no patched word ran')
            kind = 'new' if all(new) else 'old' if not any(new) else 'mixed'
            seen.setdefault(shape, set()).add(kind)
        for shape, kinds in seen.items():
            if not {'old', 'new'} <= kinds:
                problems.append(f'the {shape} sweep ran only {sorted(kinds)} regions')
        if len(pin_cycles(case_dir)) != len(vectors):
            problems.append(f'{len(pin_cycles(case_dir))} of {len(vectors)} raises')
        return problems

    plusargs = [itcm_old_arg(sorted(olds.items())), itcm_rewrite_arg(rewrites),
                irq_script(*raises), '+commit_trace', '+ack_check', '+irq_wait_max=3000']
    return Case(prog, interrupts=True, sim_check=sim_check, plusargs=plusargs)
