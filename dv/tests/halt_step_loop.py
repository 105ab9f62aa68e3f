from dv.model import isa
from dv.tests.common import Case, emit, finish, nops, program, sim_lines

COUNT = 4
FIRST_STEPS = 7
LAST_STEPS = 3


def build(params):
    prog = program(params)
    emit(prog, isa.movk(1, 9))
    prog.label('setup')
    emit(prog, isa.loopi(0, 'body', 'end', COUNT))
    nops(prog, 2)
    prog.label('body')
    emit(prog, isa.addi(2, 2, 1))
    prog.label('branch')
    emit(prog, isa.b('end'))
    prog.label('second')
    emit(prog, isa.addi(3, 2, 1))
    emit(prog, isa.addi(4, 3, 1))
    emit(prog, isa.addi(5, 4, 1))
    prog.label('end')
    emit(prog, isa.addi(6, 6, 1))
    emit(prog, isa.mvc_from(7, 'lc0'))
    finish(prog)
    labels = prog.labels

    # Step through the setup and the first pass into the second, halt in the
    # third pass and run on, and step through the start of the last pass.
    halts = '+halt_at=' + ','.join([f'{labels["setup"]:x}:1:{FIRST_STEPS}',
                                    f'{labels["second"]:x}:3:0',
                                    f'{labels["body"]:x}:{COUNT}:{LAST_STEPS}'])

    def sim_check(case_dir, result, params):
        steps = [line.split() for line in sim_lines(case_dir, 'tb control: step')]
        problems = []
        if len(steps) != FIRST_STEPS + LAST_STEPS:
            problems.append(f'{len(steps)} steps ran, expected {FIRST_STEPS + LAST_STEPS}')
        for fields in steps:
            first, count = int(fields[5], 16), int(fields[7])
            expected = 4 if first == labels['branch'] else 1
            if count != expected:
                problems.append(f'step from {first:08x} committed {count} packets, '
                                f'expected {expected}')
        if not sim_lines(case_dir, 'tb control: halted'):
            problems.append('no planned halt happened')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[halts, '+ack_check'])
