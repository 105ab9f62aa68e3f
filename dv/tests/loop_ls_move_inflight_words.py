from dv.model import isa
from dv.tests.common import Case, emit, finish, irq_script, itcm_old_arg, itcm_rewrite_arg, \
    log_events, nops, pass_words_problems, program, waiting_irq_handler

COUNT = 6
BODY = 12
MOVE = 4
PATCHED = (5, 6, 7)
OLD_STEP, NEW_STEP = 1, 100
HANDLER_WAIT = 40


def build(params):
    prog = program(params)
    name = 'inflight'

    # The handler's first packet starts the DMA write of p5 to p7, and the
    # handler waits for its response before the return.
    waiting_irq_handler(prog, params, HANDLER_WAIT)

    emit(prog, isa.Ref(lambda address, labels: isa.movk(2, labels[f'{name}_0']), 'movk ls0'))
    emit(prog, isa.movk(25, 0))
    emit(prog, isa.movk(3, 1))
    emit(prog, isa.mvc_to('ier', 3))
    emit(prog, isa.mvc_to('csr', 3))

    # Only the first pass moves LS0, in p4, so it records p0 to p4 and none
    # of p5 to p11. The irq raised at p6 of that pass is taken in its tail or
    # in the head of pass 2. Words by pass, as the instruction set has them:
    #   p5, p6, p7  pass 1 old (no write yet), pass 2 on new, because the
    #               first recorded pass finds their slots empty and reads
    #               them from fetch after the return
    emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
    nops(prog, 2)
    for k in range(BODY):
        prog.label(f'{name}_{k}')
        if k == 0:
            emit(prog, isa.addi(25, 25, 1))
        elif k == 1:
            emit(prog, isa.cmpi(2, 25, 1, 'eq'))
        elif k == MOVE:
            emit(prog, isa.mvc_to('ls0', 2, g=('p', 2)))
        elif k in PATCHED:
            emit(prog, isa.addi(15 + k, 15 + k, NEW_STEP))
        else:
            emit(prog, isa.nop())
    emit(prog, isa.nop())
    finish(prog)

    labels = prog.labels
    body = [labels[f'{name}_{k}'] for k in range(BODY)]
    olds = [(body[k], isa.addi(15 + k, 15 + k, OLD_STEP)) for k in PATCHED]
    low = body[PATCHED[0]] // 16 * 16
    high = (body[PATCHED[-1]] // 16 + 1) * 16
    plusargs = [itcm_old_arg(olds),
                itcm_rewrite_arg([(labels['irq_handler'], 1, low, high - low)]),
                irq_script((body[PATCHED[1]], 1, 0, 0, 0, 0, 0)),
                '+commit_trace', '+ack_check', '+irq_wait_max=3000']

    watched = {body[k]: f'p{k}' for k in PATCHED}
    letters = {}
    for k in PATCHED:
        letters[(isa.addi(15 + k, 15 + k, OLD_STEP),)] = 'o'
        letters[(isa.addi(15 + k, 15 + k, NEW_STEP),)] = 'n'
    expected = {f'p{k}': ['o'] + ['n'] * (COUNT - 1) for k in PATCHED}

    def sim_check(case_dir, result, params):
        lines = (case_dir / 'rtl.log').read_text().splitlines()
        written = [int(text.split()[0]) for text in lines if text.split()[1:2] == ['W']]
        takes = log_events(case_dir, 'I')
        if len(written) != 1 or len(takes) != 1:
            return [f'{len(written)} ITCM writes and {len(takes)} interrupts, expected 1 and 1']

        # The return must land after p7 of pass 1 and before p5 of pass 2.
        problems = []
        commits = [int(text.split()[2], 16) for text in lines if text.split()[1:2] == ['@']]
        landing = takes[0][2]
        runs = [number for number, pc in enumerate(commits) if pc == body[PATCHED[0]]]
        if len(runs) < 2 or not (commits.index(body[PATCHED[-1]]) < takes[0][0] <= runs[1]):
            problems.append(f'the return lands at {landing:08x} at packet {takes[0][0]}, '
                            f'not between p7 of pass 1 and p5 of pass 2')
        return problems + pass_words_problems(case_dir, result, body[0], watched, letters,
                                              expected)

    return Case(prog, interrupts=True, sim_check=sim_check, plusargs=plusargs)
