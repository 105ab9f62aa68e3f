from dv.model import isa
from dv.tests.common import Case, align, emit, finish, irq_script, log_events, \
    model_exception_problems, nops, program, skipping_handler, vector_entry

# body packets, count, (packet with the branch back, its target) or None
BODIES = {'revisit': (20, 4, (12, 2)), 'legal': (28, 3, None)}
HANDLER_LOOPS = {0: 4, 1: 30}   # irq line: packets of the handler's own LOOP0 body
PASS_REG = 24


def handler(prog, line, body):
    """Saves LOOP0, runs a LOOP0 of its own over body packets, restores LOOP0 and returns."""
    name = f'handler{line}'
    emit(prog, isa.mvc_from(20, 'lc0'))
    emit(prog, isa.mvc_from(21, 'ls0'))
    emit(prog, isa.mvc_from(22, 'le0'))
    emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{body - 1}', 2))
    nops(prog, 2)
    for k in range(body):
        prog.label(f'{name}_{k}')
        emit(prog, isa.addi(23, 23, 1))
    emit(prog, isa.mvc_to('ls0', 21))
    emit(prog, isa.mvc_to('le0', 22))
    emit(prog, isa.mvc_to('lc0', 20))
    emit(prog, isa.reti())
    nops(prog, 3)


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    raises = []

    here = prog.addr
    for offset, (line, body) in enumerate(HANDLER_LOOPS.items()):
        vector_entry(prog, params, line + 1, f'irq{line}_handler')
        prog.at(0x900 + 0x100 * offset)
        prog.label(f'irq{line}_handler')
        handler(prog, line, body)
    prog.at(here)

    emit(prog, isa.movk(1, 3))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('csr', 1))

    # An irq whose handler runs a LOOP0 of its own is taken in the first
    # pass of a body, at each packet in turn. The return lands in the live
    # body, so that pass records nothing and counts no slots until the next
    # back-edge. The revisit body overflows without the interrupt, and the
    # exception may come one pass later with it. The legal body takes 28
    # slots a pass and must never fault. The model gives the exceptions.
    for shape, (body, count, branch) in BODIES.items():
        for line in HANDLER_LOOPS:
            for packet in range(0, body, 2 if shape == 'revisit' else 3):
                name = f'{shape}_{line}_{packet}'
                emit(prog, isa.Ref(lambda address, labels, name=name:
                                   isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
                emit(prog, isa.movk(PASS_REG, 0))
                align(prog)
                emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{body - 1}', count))
                nops(prog, 2)
                for k in range(body):
                    prog.label(f'{name}_{k}')
                    if k == 0:
                        emit(prog, isa.addi(PASS_REG, PASS_REG, 1))
                    elif branch and k == branch[0] - 2:
                        emit(prog, isa.cmpi(2, PASS_REG, 1, 'eq'))
                    elif branch and k == branch[0]:
                        emit(prog, isa.b(f'{name}_{branch[1]}', g=('p', 2)))
                    elif branch and k == branch[0] + 1:
                        emit(prog, isa.movk(PASS_REG, 100))
                    else:
                        emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
                prog.label(f'{name}_after')
                emit(prog, isa.mvc_from(6, 'lc0'))
                raises.append((f'{name}_{packet}', line))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[label], 1, line, 0, 0, 0, 0) for label, line in raises])

    # A raise counts only if its packet committed, which a packet after the
    # overflow point of the revisit body may not.
    def sim_check(case_dir, result, params):
        problems = model_exception_problems(case_dir, result)
        committed = {int(fields[2], 16) for fields in map(str.split, result.log)
                     if fields[1] == '@'}
        due = sum(labels[label] in committed for label, _ in raises)
        takes = len(log_events(case_dir, 'I'))
        if takes != due:
            problems.append(f'{takes} interrupts taken, expected {due}')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, '+ack_check', '+irq_wait_max=3000'])
