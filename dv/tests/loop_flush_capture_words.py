from dv.model import isa
from dv.tests.common import Case, const, emit, finish, irq_script, itcm_old_arg, itcm_rewrite_arg, \
    log_events, nops, pass_words_problems, program, waiting_irq_handler

BUS = 0x80000000
COUNT = 6
BODY = 12
BRANCH_PASS = 2
PATCHED = 6         # skipped by the branch, so p7 would take its slot
TARGET = 7
OLD_STEP, NEW_STEP = 1, 100
HANDLER_WAIT = 40


def build(params):
    prog = program(params)
    name = 'flush'

    # The handler's first packet starts the DMA write of p6, and the handler
    # waits for its response before the return.
    waiting_irq_handler(prog, params, HANDLER_WAIT)

    const(prog, 10, BUS + 0x100)
    emit(prog, isa.movk(25, 0))
    emit(prog, isa.movk(3, 1))
    emit(prog, isa.mvc_to('ier', 3))
    emit(prog, isa.mvc_to('csr', 3))

    # Pass 2 branches from p2 over p6, so p7 comes next at the slot that holds
    # p6. The AXI load in the first delay packet holds EX1 until the irq
    # raised at p1 is ready, and the shadow makes it wait for p7, which is in
    # flight and discarded. The return lands at p7 and the pass records
    # nothing. Words by pass, as the instruction set has them:
    #   p6  pass 1 old, pass 2 not run, passes 3 to 6 old, because each of
    #       them reaches p6 at the slot where pass 1 recorded it
    emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
    nops(prog, 2)
    for k in range(BODY):
        prog.label(f'{name}_{k}')
        if k == 0:
            emit(prog, isa.addi(25, 25, 1))
        elif k == 1:
            emit(prog, isa.cmpi(2, 25, BRANCH_PASS, 'eq'))
        elif k == 2:
            emit(prog, isa.b(f'{name}_{TARGET}', g=('p', 2)))
        elif k == 3:
            emit(prog, isa.ld(26, 10, 0, g=('p', 2)))
        elif k == PATCHED:
            emit(prog, isa.addi(20, 20, NEW_STEP))
        elif k == TARGET:
            emit(prog, isa.addi(21, 21, 1))
        else:
            emit(prog, isa.nop())
    emit(prog, isa.nop())
    finish(prog)

    labels = prog.labels
    body = [labels[f'{name}_{k}'] for k in range(BODY)]
    old_word = isa.addi(20, 20, OLD_STEP)
    plusargs = [itcm_old_arg([(body[PATCHED], old_word)]),
                itcm_rewrite_arg([(labels['irq_handler'], 1, body[PATCHED] // 16 * 16, 16)]),
                irq_script((body[1], BRANCH_PASS, 0, 0, 0, 0, 0)),
                '+commit_trace', '+ack_check', '+irq_wait_max=3000']

    letters = {(old_word,): 'o', (isa.addi(20, 20, NEW_STEP),): 'n'}
    expected = {'p6': ['o', '-'] + ['o'] * (COUNT - 2)}

    def sim_check(case_dir, result, params):
        lines = (case_dir / 'rtl.log').read_text().splitlines()
        written = [int(text.split()[0]) for text in lines if text.split()[1:2] == ['W']]
        takes = log_events(case_dir, 'I')
        if len(written) != 1 or len(takes) != 1:
            return [f'{len(written)} ITCM writes and {len(takes)} interrupts, expected 1 and 1']
        problems = []
        if takes[0][2] != body[TARGET]:
            problems.append(f'the return lands at {takes[0][2]:08x}, not at p{TARGET} '
                            f'({body[TARGET]:08x})')
        return problems + pass_words_problems(case_dir, result, body[0], {body[PATCHED]: 'p6'},
                                              letters, expected)

    return Case(prog, interrupts=True, sim_check=sim_check, plusargs=plusargs)
