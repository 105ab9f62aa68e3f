from dv.model import isa
from dv.tests.common import Case, const, emit, finish, itcm_rewrite_arg, line_bytes, nops, \
    padded_loop, program, read_words, sim_lines, trace, zero_backedge_arg

COUNT = 300
BODY = 12
MOVE = 4           # packet of the move to LS0, 7 packets before the end
LOG = 0x2000       # CYCLO of every pass, one block per run
SPARE = 0x600      # lines that the DMA rewrites, never run
SPARE_LINES = 4
REWRITE_EVERY = 3  # passes between the triggers of the ITCM rewrites


def build(params):
    prog = program(params)
    line = line_bytes(params)
    runs = []
    rewrites = []

    # LOOP0 moves LS0 to its own value in every pass, so that no pass records
    # the packets after the move. Each setup sits at another word of its line,
    # and the second set of runs has the DMA writing spare ITCM lines.
    for dma in (False, True):
        for pad in range(4):
            name = f'every_{"dma" if dma else "quiet"}_{pad}'
            log = LOG + len(runs) * 4 * COUNT
            const(prog, 20, log)
            emit(prog, isa.movk(23, COUNT))
            packets = [[isa.nop()] for _ in range(BODY)]
            packets[0] = [isa.mvc_from(24, 'cyclo')]
            packets[1] = [isa.st(24, 20, 1, pi=True), isa.mvc_from(2, 'ls0')]
            packets[MOVE] = [isa.mvc_to('ls0', 2)]
            padded_loop(prog, params, 0, name, 23, pad, packets)
            emit(prog, isa.nop())
            runs.append((name, log))
            if dma:
                rewrites += [(f'{name}_0', count) for count in range(2, COUNT, REWRITE_EVERY)]
    finish(prog)

    here = prog.addr
    prog.at(SPARE)
    nops(prog, SPARE_LINES * params['issue_w'])
    prog.at(here)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], count, SPARE, SPARE_LINES * line)
                               for trigger, count in rewrites)
    pairs = [(labels[f'{name}_{BODY - 1}'], labels[f'{name}_0']) for name, _ in runs]

    def sim_check(case_dir, result, params):
        problems = []
        commits = [(cycle, pc) for cycle, kind, _, pc in trace(case_dir) if kind == 'commit']
        for name, log in runs:
            stamps = read_words(result.dtcm, log, COUNT)
            lengths = [later - earlier for earlier, later in zip(stamps, stamps[1:])]
            slow = [(number, length) for number, length in enumerate(lengths, 1) if length != BODY]
            if not slow:
                continue
            number, length = slow[0]
            body = {labels[f'{name}_{k}']: k for k in range(BODY)}
            gaps = [(body[pc], body[later_pc], later - cycle - 1)
                    for (cycle, pc), (later, later_pc) in zip(commits, commits[1:])
                    if pc in body and later_pc in body and later > cycle + 1]
            where = f', first gap of {gaps[0][2]} cycles from p{gaps[0][0]} to p{gaps[0][1]}' \
                if gaps else ''
            problems.append(f'{name}: {len(slow)} of {COUNT - 1} passes not {BODY} cycles, '
                            f'pass {number} took {length}{where}')
        written = len(sim_lines(case_dir, 'tb control: ITCM rewrite'))
        if written != len(rewrites):
            problems.append(f'{written} of {len(rewrites)} ITCM rewrites ran')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[rewrite, zero_backedge_arg(pairs), '+commit_trace'])
