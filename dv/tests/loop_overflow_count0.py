from dv.model import isa
from dv.tests.common import Case, align, emit, finish, log_events, nops, program, skipping_handler

BODY = 40
OVERFLOW = 32


def build(params):
    prog = program(params)
    skipping_handler(prog, params)
    faults = []

    # A setup with count 0 runs its body once, as count 1 does, and its single
    # pass records and counts as that of a live loop. Both raise the
    # loop-overflow exception at the packet that takes the 33rd slot, from an
    # immediate count and from a register.
    for count in (0, 1):
        for form in ('loopi', 'loop'):
            name = f'count{count}_{form}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
            emit(prog, isa.movk(28, count))
            align(prog)
            if form == 'loopi':
                emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', count))
            else:
                emit(prog, isa.loop(0, f'{name}_0', f'{name}_{BODY - 1}', 28))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
            prog.label(f'{name}_after')
            emit(prog, isa.mvc_from(6, 'lc0'))
            faults.append(f'{name}_{OVERFLOW}')
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        raised = [(cause, pc) for _, cause, pc in log_events(case_dir, 'X')]
        expected = [(5, labels[label]) for label in faults]
        if raised != expected:
            return [f'exceptions {[(c, hex(p)) for c, p in raised]}, '
                    f'expected cause 5 at {[hex(p) for _, p in expected]}']
        return []

    return Case(prog, sim_check=sim_check)
