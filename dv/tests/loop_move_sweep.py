import random
from dataclasses import dataclass
from typing import Optional

from dv.model import isa
from dv.tests.common import Case, body_gap_problems, const, emit, finish, fixed_write_windows, \
    line_bytes, nops, program, trace, wait_loop, zero_backedge_arg
SEED = 2024          # fixed seed of the drawn part of the grid
LEAD = 7             # least distance of a move to LS before its end packet
LONGEST = 30         # body packets
COUNTS = range(2, 7)
SPARE = 0x600        # ITCM word that the DMA rewrites, never run
DMA_BEATS = 16       # beats of each FIXED burst
BURST_CYCLES = 28    # about how long a burst holds the DMA port
DMA_SIZES = (0, 2, 4)
LS_REG = {0: 2, 1: 3}  # holds the loop's own start for its move to LS
NESTED = 36          # drawn nested cases below the top


@dataclass
class Sweep:
    """One loop, or an outer loop whose body holds an inner loop. Packet
    numbers count from the outer start. setup is the packet of the inner
    setup, and the inner body starts 3 packets after it."""
    outer: int                       # loop number of the outer or single loop
    length: int                      # outer body packets
    count: int
    move: Optional[int] = None       # outer packet of the move to the outer LS
    setup: Optional[int] = None
    inner_length: int = 0
    inner_count: int = 0
    inner_move: Optional[int] = None  # inner packet of the move to the inner LS
    dma: Optional[int] = None        # log2 of the FIXED beat bytes, or no DMA
    pad: int = 0                     # word of its line that the setup takes
    wrap: Optional[int] = None       # outer packet placed at address 0

    @property
    def inner(self):
        return 1 - self.outer

    @property
    def nested(self):
        return self.setup is not None

    @property
    def inner_start(self):
        return self.setup + 3

    @property
    def inner_end(self):
        return self.inner_start + self.inner_length - 1

    def name(self):
        text = f'L{self.outer}_b{self.length}_c{self.count}'
        if self.nested:
            text += f'_in{self.inner}_s{self.setup}_b{self.inner_length}_c{self.inner_count}'
        for what, value in (('m', self.move), ('im', self.inner_move), ('dma', self.dma),
                            ('top', self.wrap)):
            if value is not None:
                text += f'_{what}{value}'
        return text

    def legal(self):
        if not 4 <= self.length <= LONGEST:
            return False
        if self.move is not None:
            if self.move > self.length - 1 - LEAD:
                return False
            if self.nested and (self.move == self.setup
                                or self.inner_start <= self.move <= self.inner_end):
                return False
        if self.nested:
            if self.inner_end >= self.length - 1 or not 4 <= self.inner_length:
                return False
            if self.inner_move is not None and self.inner_move > self.inner_length - 1 - LEAD:
                return False
        return True


# GRID
# The combinations are drawn from the fixed SEED, because the whole product
# would time far more back-edges and exits than the 256 pairs the testbench
# takes. Every legal move distance of a single loop is still met.
def single_cases(rng):
    cases = []

    # every legal distance of the move, in the first, second or a drawn packet
    for distance in range(LEAD, LONGEST):
        move = (0, 1, None)[distance % 3]
        if move is None or move + distance >= LONGEST:
            move = rng.randrange(0, LONGEST - distance)
        length = move + distance + 1
        cases.append(Sweep(rng.randrange(2), length, rng.choice(COUNTS), move=move,
                           dma=rng.choice(DMA_SIZES) if rng.randrange(2) else None,
                           pad=rng.randrange(4)))
    for length in (4, 5, 8, 17, 30):
        cases.append(Sweep(rng.randrange(2), length, rng.choice(COUNTS),
                           dma=rng.choice(DMA_SIZES) if rng.randrange(2) else None,
                           pad=rng.randrange(4)))

    # the first two packets once more under each DMA beat size
    for move in (0, 1):
        for size in DMA_SIZES:
            length = rng.randrange(move + LEAD + 1, LONGEST + 1)
            cases.append(Sweep(rng.randrange(2), length, rng.choice(COUNTS), move=move,
                               dma=size, pad=rng.randrange(4)))
    return cases


def nested_case(rng, where):
    """A drawn legal nested pair whose outer move lies where asked: none,
    first, second, before (the inner setup), pads, tail."""
    while True:
        setup = rng.choice((0, 0, 1, 1, 2, 3, 5))
        inner_length = rng.randrange(4, 19)
        tail = rng.randrange(1, 12)
        if where == 'tail':
            tail = rng.randrange(LEAD + 1, 14)
        case = Sweep(rng.randrange(2), setup + 3 + inner_length + tail, rng.choice(COUNTS),
                     setup=setup, inner_length=inner_length, inner_count=rng.choice(COUNTS),
                     pad=rng.randrange(4))
        case.move = {'none': None, 'first': 0, 'second': 1,
                     'before': rng.randrange(0, setup) if setup else None,
                     'pads': setup + rng.randrange(1, 3),
                     'tail': rng.randrange(case.inner_end + 1, case.length - LEAD)
                     if case.length - LEAD > case.inner_end + 1 else None}[where]
        if rng.randrange(3) or where == 'none':
            choices = [None, 0, 1] + list(range(inner_length - LEAD))
            case.inner_move = rng.choice([m for m in choices
                                          if m is None or m < inner_length - LEAD])
        if where == 'none' and case.inner_move is None and inner_length > LEAD:
            case.inner_move = rng.randrange(inner_length - LEAD)
        case.dma = rng.choice(DMA_SIZES) if rng.randrange(2) else None
        if case.legal() and (where == 'none' or case.move is not None):
            return case


def nested_cases(rng):
    places = ('none', 'first', 'second', 'before', 'pads', 'tail')
    return [nested_case(rng, places[index % len(places)]) for index in range(NESTED)]


def top_case(rng, params):
    """The one pair whose bodies cross the top of the ITCM. Each build places
    address 0 in another part: inside the inner body, in the outer tail, or
    in the outer head before the inner setup."""
    part = 0 if params['issue_w'] == 4 else 1 if params['vlen'] >= 1024 else 2
    case = Sweep(0, 26, 3, move=1, setup=3, inner_length=12, inner_count=3, inner_move=2,
                 pad=0)
    case.outer = rng.randrange(2)
    case.wrap = (case.inner_start + 5, case.inner_end + 2, 2)[part]
    return case


# CODE
def put(prog, top, *ops):
    address = prog.addr % top
    prog.at(address)
    emit(prog, *ops)
    return address


def filler(k, inner=False):
    register = (9 if inner else 5) + k % 4
    return isa.addi(register, register, 1)


def emit_sweep(prog, params, case):
    """The setup, the body and one exit packet, from prog.addr, wrapping at the
    top. Returns the addresses of the outer packets and of the exit."""
    top = params['itcm_bytes']
    addresses = []
    put(prog, top, isa.loopi(case.outer, 3, case.length - 1, case.count))
    put(prog, top, isa.nop())
    put(prog, top, isa.nop())
    for k in range(case.length):
        if k == case.move:
            ops = [isa.mvc_to(f'ls{case.outer}', LS_REG[case.outer])]
        elif case.nested and k == case.setup:
            ops = [isa.loopi(case.inner, 3, case.inner_length - 1, case.inner_count)]
        elif case.nested and case.inner_start <= k <= case.inner_end:
            step = k - case.inner_start
            ops = [isa.mvc_to(f'ls{case.inner}', LS_REG[case.inner]) if step == case.inner_move
                   else filler(step, inner=True)]
        else:
            ops = [filler(k)]
        addresses.append(put(prog, top, *ops))
    exit_address = put(prog, top, isa.addi(4, 4, 1))
    return addresses, exit_address


def start_registers(prog, params, case, setup):
    top = params['itcm_bytes']
    const(prog, LS_REG[case.outer], (setup + 12) % top)
    if case.nested:
        const(prog, LS_REG[case.inner], (setup + 12 + 4 * case.inner_start) % top)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    top = params['itcm_bytes']
    rng = random.Random(SEED)
    cases = single_cases(rng) + nested_cases(rng)
    rng.shuffle(cases)
    cases.sort(key=lambda case: case.dma is not None)
    crossing = top_case(rng, params)
    runs = []  # (case, outer addresses, exit, dma run)

    # Quiet cases go first, so that no FIXED stream of a DMA case can run
    # into a quiet one.
    for case in cases:
        setup = prog.addr + 4 * (2 if case.nested else 1)
        while setup % line != 4 * case.pad:
            setup += 4
        if setup >= 0x8000:
            raise ValueError('each start must load with one MOVK')
        start_registers(prog, params, case, setup)
        while prog.addr != setup:
            emit(prog, isa.nop())
        addresses, exit_address = emit_sweep(prog, params, case)
        runs.append((case, addresses, exit_address, case.dma))

    # Across the top, quiet and then with DMA. The block is reached by BR and
    # returns by BR, and its setup takes numeric fields.
    setup = (-4 * (3 + crossing.wrap)) % top
    for size in (None, 2):
        label = f'back_{size}'
        start_registers(prog, params, crossing, setup)
        const(prog, 16, setup)
        emit(prog, isa.Ref(lambda address, labels, label=label: isa.movk(17, labels[label]),
                           f'movk {label}'))
        emit(prog, isa.br(16))
        nops(prog, 3)
        prog.label(label)
        emit(prog, isa.nop())

    # let the last bursts end before the stop packet
    wait_loop(prog, 100)
    finish(prog)
    here = prog.addr
    prog.at(setup)
    addresses, exit_address = emit_sweep(prog, params, crossing)
    put(prog, top, isa.br(17))
    for _ in range(3):
        put(prog, top, isa.nop())
    prog.at(here)
    runs.append((crossing, addresses, exit_address, None))
    runs.append((crossing, addresses, exit_address, 2))

    here = prog.addr
    prog.at(SPARE)
    nops(prog, params['issue_w'])
    prog.at(here)

    # edges, exits and DMA triggers of every run
    checks, fixed, passes = [], [], {}
    for case, addresses, exit_address, dma in runs:
        name = case.name() + ('' if dma is None or case.wrap is None else '_dma')
        pairs = {(addresses[-1], addresses[0]): ('outer back-edge', case.count - 1),
                 (addresses[-1], exit_address): ('outer exit', 1)}
        if case.nested:
            pairs[(addresses[case.inner_end], addresses[case.inner_start])] = \
                ('inner back-edge', case.count * (case.inner_count - 1))
            pairs[(addresses[case.inner_end], addresses[case.inner_end + 1])] = \
                ('inner exit', case.count)
        setup = (addresses[0] - 12) % top
        checks.append((name, setup, pairs, {address: k for k, address in enumerate(addresses)},
                       dma))

        # FIXED bursts from the first pass on, about as long as the loops run
        seen = passes.get(addresses[0], 0)
        passes[addresses[0]] = seen + case.count
        if dma is not None:
            cycles = case.count * (case.length + (case.inner_count - 1) * case.inner_length
                                   if case.nested else case.length)
            fixed.append((addresses[0], seen + 1, SPARE, DMA_BEATS,
                          max(1, round(cycles / BURST_CYCLES)), dma))
    timed = sorted({pair for _, _, pairs, _, _ in checks for pair in pairs})
    plusargs = [zero_backedge_arg(timed), '+commit_trace']
    if fixed:
        plusargs.append('+itcm_fixed=' + ','.join(
            f'{pc:x}:{count}:{address:x}:{beats}:{bursts}:{size}'
            for pc, count, address, beats, bursts, size in fixed))

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        runs = fixed_write_windows(case_dir)
        windows = [(low, high) for low, high, _ in runs]
        written = sum(beats for _, _, beats in runs)
        problems, report = [], []
        planned = sum(beats * bursts for _, _, _, beats, bursts, _ in fixed)
        if written != planned:
            problems.append(f'the DMA wrote {written} of {planned} FIXED beats')

        # the events of each run, from its setup
        segments = [[] for _ in checks]
        index = -1
        for event in events:
            if event[1] == 'commit' and index + 1 < len(checks) \
                    and event[3] == checks[index + 1][1]:
                index += 1
            if index >= 0:
                segments[index].append(event)

        for (name, _, pairs, body, dma), segment in zip(checks, segments):
            slow, total = [], dict.fromkeys(pairs, 0)
            outer_pass, inner_pass = 1, 1
            commits = [(cycle, pc) for cycle, kind, _, pc in segment if kind == 'commit']
            for (before, previous), (cycle, pc) in zip(commits, commits[1:]):
                kind, _ = pairs.get((previous, pc), (None, 0))
                if kind is None:
                    continue
                total[(previous, pc)] += 1
                if cycle != before + 1:
                    slow.append(f'{kind} {previous:08x} to {pc:08x} in outer pass {outer_pass}'
                                + (f' inner pass {inner_pass}' if kind.startswith('inner') else '')
                                + f' took {cycle - before - 1} cycles at cycle {cycle}')
                if kind == 'outer back-edge':
                    outer_pass, inner_pass = outer_pass + 1, 1
                elif kind == 'inner back-edge':
                    inner_pass += 1
            found = []
            if slow:
                timed_count = sum(count for _, count in pairs.values())
                found.append(f'{name}: {len(slow)} of {timed_count} back-edges and exits slow, '
                             f'first {slow[0]}')
            found += [f'{name}: {kind} {end:08x} to {start:08x} taken {total[(end, start)]} '
                      f'times, expected {count}'
                      for (end, start), (kind, count) in pairs.items()
                      if total[(end, start)] != count]
            found += body_gap_problems(segment, name, body)
            if dma is not None and segment and not any(
                    low <= segment[-1][0] and high >= segment[0][0] for low, high in windows):
                found.append(f'{name}: no FIXED write ran during the loops')
            problems += found
            report += [name] + [f'  {text}' for text in slow + found[1:]]
        (case_dir / 'sweep.txt').write_text('\n'.join(report) + '\n')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=plusargs)
