from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, enable_interrupts, finish, \
    irq_script, itcm_old_arg, itcm_rewrite_arg, log_events, nops, pass_words_problems, program, \
    trace, waiting_irq_handler

OUTER_COUNT = 3
INNER_COUNT = 8
HEAD = 4            # outer packets before the inner setup
INNER = 16
TAIL = 2
OLD_STEP, NEW_STEP = 1, 100
HANDLER_WAIT = 40


def build(params):
    prog = program(params)
    name = 'edges'

    # The handler's first packet starts the DMA writes of the lines of i0 and
    # of the end packet, and the handler waits for their responses before the
    # return.
    waiting_irq_handler(prog, params, HANDLER_WAIT)

    enable_interrupts(prog, 4)

    # The irq taken at q0 of outer pass 2 returns into the outer head, so that
    # pass records nothing and its inner loop reads i0 and the end packet from
    # fetch after the writes, from two lines. Every inner back-edge must still
    # take no cycle. Words of both by inner pass, as the instruction set has
    # them: old in outer pass 1, new in outer pass 2, old in outer pass 3,
    # which replays the recordings of pass 1.
    emit(prog, isa.loopi(1, f'{name}_q0', f'{name}_q{HEAD + 3 + TAIL - 1}', OUTER_COUNT))
    nops(prog, 2)
    for k in range(HEAD):
        prog.label(f'{name}_q{k}')
        emit(prog, isa.nop())
    prog.label(f'{name}_q{HEAD}')
    emit(prog, isa.loopi(0, f'{name}_i0', f'{name}_i{INNER - 1}', INNER_COUNT))
    for k in (1, 2):
        prog.label(f'{name}_q{HEAD + k}')
        emit(prog, isa.nop())
    align(prog)
    for k in range(INNER):
        prog.label(f'{name}_i{k}')
        if k in (0, INNER - 1):
            emit(prog, isa.addi(20 + k % 2, 20 + k % 2, NEW_STEP))
        else:
            emit(prog, isa.addi(22 + k % 4, 22 + k % 4, 1))
    for k in range(TAIL):
        prog.label(f'{name}_q{HEAD + 3 + k}')
        emit(prog, isa.nop())
    finish(prog)

    labels = prog.labels
    start, end = labels[f'{name}_i0'], labels[f'{name}_i{INNER - 1}']
    watched = {start: 'i0', end: f'i{INNER - 1}'}
    olds = {start: isa.addi(20, 20, OLD_STEP), end: isa.addi(21, 21, OLD_STEP)}
    plusargs = [itcm_old_arg(olds.items()),
                itcm_rewrite_arg([(labels['irq_handler'], 1, address // 16 * 16, 16)
                                  for address in watched]),
                irq_script((labels[f'{name}_q0'], 2, 0, 0, 0, 0, 0)),
                '+commit_trace', '+ack_check', '+irq_wait_max=3000']
    letters = {}
    for register in (20, 21):
        letters[(isa.addi(register, register, OLD_STEP),)] = 'o'
        letters[(isa.addi(register, register, NEW_STEP),)] = 'n'
    runs = ['o'] * INNER_COUNT + ['n'] * INNER_COUNT + ['o'] * INNER_COUNT
    expected = {what: runs for what in watched.values()}

    def sim_check(case_dir, result, params):
        lines = (case_dir / 'rtl.log').read_text().splitlines()
        written = [text for text in lines if text.split()[1:2] == ['W']]
        takes = log_events(case_dir, 'I')
        if len(written) != 2 or len(takes) != 1:
            return [f'{len(written)} ITCM writes and {len(takes)} interrupts, expected 2 and 1']
        problems = []
        if takes[0][2] not in [labels[f'{name}_q{k}'] for k in range(HEAD + 1)]:
            problems.append(f'the return lands at {takes[0][2]:08x}, not in the outer head')
        found, taken = backedge_problems(trace(case_dir), {(end, start)})
        if (end, start) not in taken:
            problems.append('the inner back-edge was never taken')
        return problems + found[:6] + pass_words_problems(
            case_dir, result, start, watched, letters, expected)

    return Case(prog, interrupts=True, sim_check=sim_check, plusargs=plusargs)
