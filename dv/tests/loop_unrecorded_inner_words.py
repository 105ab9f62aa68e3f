from dv.model import isa
from dv.tests.common import Case, emit, enable_interrupts, finish, irq_script, itcm_old_arg, \
    itcm_rewrite_arg, log_events, nops, pass_words_problems, program, waiting_irq_handler

OUTER_COUNT = 3
INNER_COUNT = 6
HEAD = 10           # outer packets before the inner setup
INNER = 12
TAIL = 3
PATCHED = 3
BRANCH, TARGET = 5, 9
OLD_STEP, NEW_STEP = 1, 100
VARIANTS = (('move', 1), ('move', 0), ('return', 1))    # (why pass 2 records nothing, outer loop)


def build(params):
    prog = program(params)
    blocks = []

    waiting_irq_handler(prog, params)

    enable_interrupts(prog, 4)

    # Outer pass 2 records nothing, after a move of the outer LS to its own
    # value in q2 or after an irq return into its head. The inner loop set up
    # in it then records nothing either. The DMA writes i3 from its commit in
    # the first inner pass of that outer pass, and the B in i5 to i9, taken
    # in every inner pass, is the redirect after the response. Words of i3 by
    # inner pass, as the instruction set has them:
    #   outer pass 1  old in every inner pass
    #   outer pass 2  old in the first, either until a branch commits after
    #                 the write response, new in every pass after that
    #   outer pass 3  old, because its first inner pass reaches i3 at the
    #                 slot where outer pass 1 recorded it
    for why, outer in VARIANTS:
        inner = 1 - outer
        name = f'{why}_{outer}'
        emit(prog, isa.movk(25, 0))
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(3, labels[f'{name}_q0']), f'movk {name}'))
        emit(prog, isa.loopi(outer, f'{name}_q0', f'{name}_q{HEAD + 3 + TAIL - 1}',
                             OUTER_COUNT))
        nops(prog, 2)
        for k in range(HEAD):
            prog.label(f'{name}_q{k}')
            if k == 0:
                emit(prog, isa.addi(25, 25, 1))
            elif k == 1:
                emit(prog, isa.cmpi(2, 25, 2, 'eq'))
            elif k == 2 and why == 'move':
                emit(prog, isa.mvc_to(f'ls{outer}', 3, g=('p', 2)))
            else:
                emit(prog, isa.nop())
        prog.label(f'{name}_q{HEAD}')
        emit(prog, isa.loopi(inner, f'{name}_i0', f'{name}_i{INNER - 1}', INNER_COUNT))
        for k in (1, 2):
            prog.label(f'{name}_q{HEAD + k}')
            emit(prog, isa.nop())
        for k in range(INNER):
            prog.label(f'{name}_i{k}')
            if k == PATCHED:
                emit(prog, isa.addi(20, 20, NEW_STEP))
            elif k == BRANCH:
                emit(prog, isa.b(f'{name}_i{TARGET}'))
            else:
                emit(prog, isa.nop())
        for k in range(TAIL):
            prog.label(f'{name}_q{HEAD + 3 + k}')
            emit(prog, isa.nop())
        blocks.append((name, why))
    finish(prog)

    labels = prog.labels
    old_word = isa.addi(20, 20, OLD_STEP)
    patched = [labels[f'{name}_i{PATCHED}'] for name, _ in blocks]
    plusargs = [itcm_old_arg((address, old_word) for address in patched),
                itcm_rewrite_arg((address, INNER_COUNT + 1, address // 16 * 16, 16)
                                 for address in patched),
                irq_script(*[(labels[f'{name}_q0'], 2, 0, 0, 0, 0, 0)
                             for name, why in blocks if why == 'return']),
                '+commit_trace', '+ack_check', '+irq_wait_max=3000']
    letters = {(old_word,): 'o', (isa.addi(20, 20, NEW_STEP),): 'n'}

    def sim_check(case_dir, result, params):
        lines = (case_dir / 'rtl.log').read_text().splitlines()
        commits = [int(text.split()[2], 16) for text in lines if text.split()[1:2] == ['@']]
        written = [int(text.split()[0]) for text in lines if text.split()[1:2] == ['W']]
        takes = log_events(case_dir, 'I')
        returns = sum(why == 'return' for _, why in blocks)
        if len(written) != len(blocks) or len(takes) != returns:
            return [f'{len(written)} ITCM writes and {len(takes)} interrupts, expected '
                    f'{len(blocks)} and {returns}']
        problems = []
        irq = iter(takes)
        for (name, why), response in zip(blocks, written):
            inner_start = labels[f'{name}_i0']
            if why == 'return':
                landing = next(irq)[2]
                head = [labels[f'{name}_q{k}'] for k in range(HEAD + 1)]
                if landing not in head:
                    problems.append(f'{name}: the return lands at {landing:08x}, not in the '
                                    f'outer head')

            # Inner passes of outer pass 2 that start after the landing of
            # the first branch that commits after the write response.
            branch = labels[f'{name}_i{BRANCH}']
            redirect = next((number for number in range(response, len(commits))
                             if commits[number] == branch), None)
            starts = [number for number, pc in enumerate(commits) if pc == inner_start]
            if redirect is None or len(starts) != OUTER_COUNT * INNER_COUNT:
                problems.append(f'{name}: {len(starts)} inner passes, no branch after the write')
                continue
            second = [['?'] if number <= redirect else ['n']
                      for number in starts[INNER_COUNT + 1:2 * INNER_COUNT]]
            expected = ['o'] * (INNER_COUNT + 1) + [''.join(run) for run in second] \
                + ['o'] * INNER_COUNT
            if 'n' not in expected:
                problems.append(f'{name}: no inner pass after the redirect in outer pass 2')
            problems += pass_words_problems(case_dir, result, inner_start,
                                            {labels[f'{name}_i{PATCHED}']: 'i3'}, letters,
                                            {'i3': expected}, f'{name}: ')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check, plusargs=plusargs)
