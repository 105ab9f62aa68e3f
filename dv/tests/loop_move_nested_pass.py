from dv.model import isa
from dv.tests.common import Case, const, emit, finish, fixed_stream, fixed_write_windows, \
    line_bytes, placed_loop_setup, program, read_words, reserve_spare, spare_in_bank, trace, \
    wait_loop

COUNT = 6            # outer passes
LENGTH = 28          # outer body packets
SETUP = 2            # outer packet of the inner setup
INNER_LENGTH = 18
INNER_COUNT = 4
OUTER_MOVE = 4       # outer packet of the move to LS1
INNER_MOVE = 9       # inner packet of the move to LS0
PASS_CYCLES = LENGTH + (INNER_COUNT - 1) * INNER_LENGTH
LOG = 0x2000         # CYCLO of every outer pass, one block per run
SPARE = 0x600        # lines whose first words the DMA rewrites, never run
BEATS = 16           # word beats of each FIXED burst
BURST_CYCLES = 28    # about how long a burst of word beats holds the DMA port
DRAIN = 3            # wait loops after a run with DMA, so its bursts end before the next run

# DMA of each run: none, or the spare line in the bank of the first inner rest
# packet or in the other bank
TRAFFIC = (None, 'rest_bank', 'other_bank')


def build(params):
    prog = program(params)
    labels = prog.labels
    line = line_bytes(params)
    inner_start = SETUP + 3
    inner_end = inner_start + INNER_LENGTH - 1
    rest = inner_start + INNER_MOVE + 3
    runs = []

    # The program of the sweep case L1_b28_c6_in0_s2_b18_c4_m4_im9_dma2,
    # stamped in q0 and q1. LOOP1 moves LS1 to its own value in q4 and LOOP0
    # moves LS0 to its own value in q14, so the tail of every inner pass and
    # of every outer pass runs from fetch. Each run places the LOOP1 setup
    # at another word of its line. The runs without DMA go first.
    for traffic in TRAFFIC:
        for pad in range(4):
            name = f'{traffic or "quiet"}_{pad}'
            log = LOG + len(runs) * 4 * COUNT
            const(prog, 20, log)
            loads = [(3, f'{name}_0', f'movk {name} ls1'),
                     (2, f'{name}_{inner_start}', f'movk {name} ls0')]
            placed_loop_setup(prog, name, 1, f'{name}_{LENGTH - 1}', COUNT, loads, pad)
            for k in range(LENGTH):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.mvc_from(24, 'cyclo'))
                elif k == 1:
                    emit(prog, isa.st(24, 20, 1, pi=True))
                elif k == SETUP:
                    emit(prog, isa.loopi(0, f'{name}_{inner_start}', f'{name}_{inner_end}',
                                         INNER_COUNT))
                elif k == OUTER_MOVE:
                    emit(prog, isa.mvc_to('ls1', 3))
                elif k == inner_start + INNER_MOVE:
                    emit(prog, isa.mvc_to('ls0', 2))
                elif inner_start <= k <= inner_end:
                    register = 9 + (k - inner_start) % 4
                    emit(prog, isa.addi(register, register, 1))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            prog.label(f'{name}_exit')
            emit(prog, isa.addi(4, 4, 1))
            if traffic:
                for _ in range(DRAIN):
                    wait_loop(prog, 120)
            runs.append((name, traffic, log))
    finish(prog)
    reserve_spare(prog, params, SPARE)

    # FIXED bursts from the setup on, a little longer than the loops run
    fixed = []
    bursts = COUNT * PASS_CYCLES // BURST_CYCLES + 3
    for name, traffic, _ in runs:
        if traffic:
            address = spare_in_bank(SPARE, line, labels[f'{name}_{rest}'])
            if traffic == 'other_bank':
                address = spare_in_bank(SPARE, line, labels[f'{name}_{rest}'] + line)
            fixed.append(fixed_stream(labels[f'{name}_setup'], address, BEATS, bursts))

    def pass_figures(events, name):
        """Cycles of every outer pass from its q0 to the next q0, or to the
        exit for the last, and the bubbles of the passes after the first."""
        body = {labels[f'{name}_{k}']: f'q{k}' for k in range(LENGTH)}
        body[labels[f'{name}_exit']] = 'exit'
        start, exit_address = labels[f'{name}_0'], labels[f'{name}_exit']
        commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
        first = next((index for index, (_, pc) in enumerate(commits)
                      if pc == labels[f'{name}_setup']), None)
        if first is None:
            return [], {}
        starts, end, bubbles = [], None, {}
        for (before, previous), (cycle, pc) in zip(commits[first:], commits[first + 1:]):
            if pc == start:
                starts.append(cycle)
            if len(starts) > 1 and previous in body and pc in body and cycle > before + 1:
                where = f'{cycle - before - 1} cycles from {body[previous]} to {body[pc]}'
                bubbles[where] = bubbles.get(where, 0) + 1
            if pc == exit_address:
                end = cycle
                break
        marks = starts + ([end] if end is not None else [])
        return [later - earlier for earlier, later in zip(marks, marks[1:])], bubbles

    def sim_check(case_dir, result, params):
        problems, report = [], []
        events = trace(case_dir)
        windows = [(low, high) for low, high, _ in fixed_write_windows(case_dir)]
        if len(windows) != len(fixed):
            problems.append(f'{len(windows)} of {len(fixed)} FIXED streams ran')
        setups = {}
        for cycle, kind, _, pc in events:
            if kind == 'commit':
                setups.setdefault(pc, cycle)
        bounds = [setups.get(labels[f'{name}_setup'], 0) for name, _, _ in runs]
        bounds.append(setups.get(labels['stop'], 0))
        for low, high in windows:
            inside = [index for index, begin in enumerate(bounds[:-1])
                      if begin <= low and high < bounds[index + 1]]
            if not inside or not runs[inside[0]][1]:
                problems.append(f'FIXED writes in cycles {low} to {high} reach past their run')
        for name, traffic, log in runs:
            stamps = read_words(result.dtcm, log, COUNT)
            stamped = [later - earlier for earlier, later in zip(stamps, stamps[1:])]
            lengths, bubbles = pass_figures(events, name)
            figures = ', '.join(map(str, lengths))
            places = ', '.join(f'{where} in {count} passes' for where, count in bubbles.items())
            report.append(f'{name}: {figures}' + (f'; bubbles {places}' if places else ''))
            found = []
            if len(lengths) != COUNT:
                found.append(f'{name}: {len(lengths)} passes timed, expected {COUNT}')
            elif lengths[:-1] != stamped:
                found.append(f'{name}: stamps give {stamped}, the commit trace {lengths[:-1]}')
            elif any(length != PASS_CYCLES for length in lengths[1:]):
                found.append(f'{name}: outer passes took {figures} cycles, expected '
                             f'{PASS_CYCLES} after the first; bubbles {places}')
            if traffic:
                begin = setups.get(labels[f'{name}_setup'])
                ends = [cycle for cycle, kind, _, pc in events
                        if kind == 'commit' and pc == labels[f'{name}_exit']]
                if begin is None or not ends or not any(
                        low <= begin + PASS_CYCLES and high >= ends[0] for low, high in windows):
                    found.append(f'{name}: the FIXED writes did not cover the passes after the '
                                 'first')
            problems += found
        (case_dir / 'passes.txt').write_text('\n'.join(report) + '\n')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=['+itcm_fixed=' + ','.join(fixed), '+commit_trace'])
