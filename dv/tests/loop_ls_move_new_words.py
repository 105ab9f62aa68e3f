from dv.model import isa
from dv.tests.common import Case, const, emit, finish, irq_script, itcm_old_arg, itcm_rewrite_arg, \
    log_events, nops, pass_words_problems, program, waiting_irq_handler

BUS = 0x80000000
DEVICE = BUS + 0x100
COUNT = 40
BODY = 12
MOVE = 4
PATCHED = 8
FIRST_MOVE = 25     # first pass whose guard on the move passes
WRITE_PASS = 4      # pass whose p0 starts the DMA write of p8
IRQ_PASS = 8        # pass whose p11 raises irq 0
OLD_STEP, NEW_STEP = 1, 100
HANDLER_WAIT = 8


def store_values(case_dir):
    """Data of the word stores to DEVICE on the master port, in order."""
    values = []
    path = case_dir / 'axi.log'
    for line in (path.read_text().splitlines() if path.is_file() else []):
        fields = line.split()
        if fields and fields[0] == 'W' and int(fields[1], 16) == DEVICE:
            values.append(int(fields[5], 16) & 0xFFFFFFFF)
    return values


def build(params):
    prog = program(params)
    name = 'words'

    waiting_irq_handler(prog, params, HANDLER_WAIT)

    const(prog, 10, DEVICE)
    emit(prog, isa.Ref(lambda address, labels: isa.movk(2, labels[f'{name}_0']), 'movk ls0'))
    emit(prog, isa.movk(1, 0))
    emit(prog, isa.movk(7, 0))
    emit(prog, isa.movk(3, 1))
    emit(prog, isa.mvc_to('ier', 3))
    emit(prog, isa.mvc_to('csr', 3))

    # From pass 25 on p4 moves LS0 to its own value, so p8 runs after a
    # committed move in every later pass. The DMA writes p8 in pass 4 and the
    # irq taken in a pass after its response returns into the body, so every
    # line fetched after that return holds the new step.
    emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
    nops(prog, 2)
    for k in range(BODY):
        prog.label(f'{name}_{k}')
        if k == 0:
            emit(prog, isa.st(1, 10, 0))
        elif k == 1:
            emit(prog, isa.addi(7, 7, 1))
        elif k == 2:
            emit(prog, isa.cmpi(1, 7, FIRST_MOVE, 'ge'))
        elif k == MOVE:
            emit(prog, isa.mvc_to('ls0', 2, g=('p', 1)))
        elif k == PATCHED:
            emit(prog, isa.addi(1, 1, NEW_STEP))
        else:
            emit(prog, isa.nop())
    emit(prog, isa.st(1, 10, 0))
    finish(prog)

    labels = prog.labels
    body = [labels[f'{name}_{k}'] for k in range(BODY)]
    patched = body[PATCHED]
    old_word = isa.addi(1, 1, OLD_STEP)
    line_start = patched // 16 * 16
    plusargs = [itcm_old_arg([(patched, old_word)]),
                itcm_rewrite_arg([(body[0], WRITE_PASS, line_start, 16)]),
                irq_script((body[BODY - 1], IRQ_PASS, 0, 0, 0, 0, 0)),
                '+commit_trace', '+ack_check', '+irq_wait_max=3000']

    def sim_check(case_dir, result, params):
        problems = []
        lines = (case_dir / 'rtl.log').read_text().splitlines()
        written = [int(text.split()[0]) for text in lines if text.split()[1:2] == ['W']]
        takes = log_events(case_dir, 'I')
        if len(written) != 1 or len(takes) != 1:
            return [f'{len(written)} ITCM writes and {len(takes)} interrupts, expected 1 and 1']
        taken_at, _, landing = takes[0]
        if written[0] > taken_at:
            problems.append(f'the write responded at packet {written[0]}, after the '
                            f'interrupt at packet {taken_at}')
        if landing not in body:
            return problems + [f'the return lands at {landing:08x}, outside the body']

        # pass of the landing
        landing_pass = 0
        for text in lines:
            fields = text.split()
            if fields[1] == 'I':
                break
            landing_pass += fields[1:3] == ['@', f'{body[0]:08x}']
        landing_pass += landing == body[0]
        landed_before = body.index(landing) <= PATCHED

        expected = ['o'] * COUNT
        expected[FIRST_MOVE - 1:] = ['n'] * (COUNT - FIRST_MOVE + 1)
        if landed_before:
            expected[landing_pass - 1] = 'n'
        problems += pass_words_problems(case_dir, result, body[0], {patched: 'p8'},
                                        {(old_word,): 'o', (isa.addi(1, 1, NEW_STEP),): 'n'},
                                        {'p8': expected})

        values = store_values(case_dir)
        if len(values) != COUNT + 1:
            return problems + [f'{len(values)} stores on the master port, expected {COUNT + 1}']
        steps = [later - earlier for earlier, later in zip(values, values[1:])]
        late = [number for number in range(FIRST_MOVE, COUNT + 1) if steps[number - 1] != NEW_STEP]
        if late:
            problems.append(f'passes {late} after the move did not add {NEW_STEP} '
                            f'(steps by pass {steps})')
        if landed_before and steps[landing_pass - 1] != NEW_STEP:
            problems.append(f'pass {landing_pass}, which the return lands in at p'
                            f'{body.index(landing)}, added {steps[landing_pass - 1]}')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check, plusargs=plusargs)
