from dv.model import isa
from dv.tests.common import Case, align, emit, finish, flow_problems, model_exception_problems, \
    nops, program, skipping_handler, trace, zero_backedge_arg

OUTER = 3
LENGTH = 46        # LOOP1 body packets
MOVE = 25          # packet of the move to LS1
SETUP = 28         # packet of the LOOPI 0 setup, after the move has committed
INNER = 8          # LOOP0 body packets
INNER_COUNT = 3


def build(params):
    prog = program(params)
    labels = prog.labels
    skipping_handler(prog, params)
    first = SETUP + 3
    last = first + INNER - 1
    runs = []

    # LOOP1 moves LS1 to its own value in p25, so from there on its pass
    # records nothing. The inner loop is set up after the move, and its passes
    # run the pass well past the 32nd packet, which must never raise loop
    # overflow. Each run places the LOOP1 setup at another word of its line.
    for pad in range(params['issue_w']):
        name = f'nest_{pad}'
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(29, labels[f'{name}_exit']), f'movk {name} resume'))
        align(prog)
        nops(prog, pad)
        prog.label(f'{name}_setup')
        emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{LENGTH - 1}', OUTER))
        nops(prog, 2)
        for k in range(LENGTH):
            prog.label(f'{name}_{k}')
            if k == 0:
                emit(prog, isa.mvc_from(2, 'ls1'))
            elif k == MOVE:
                emit(prog, isa.mvc_to('ls1', 2))
            elif k == SETUP:
                emit(prog, isa.loopi(0, f'{name}_{first}', f'{name}_{last}', INNER_COUNT))
            else:
                emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
        prog.label(f'{name}_exit')
        emit(prog, isa.mvc_from(10, 'ecause'))
        emit(prog, isa.nop())
        runs.append(name)
    finish(prog)

    checks = []
    pairs = []
    for name in runs:
        order = ['setup', 'setup_1', 'setup_2'] + list(range(LENGTH)) + ['exit']
        addresses = [labels[f'{name}_setup'] + 4 * index for index in range(len(order))]
        region = {address: index for index, address in enumerate(addresses)}
        edges = [(labels[f'{name}_{last}'], labels[f'{name}_{first}']),
                 (labels[f'{name}_{LENGTH - 1}'], labels[f'{name}_0'])]
        pairs += edges
        checks.append((name, region, edges))

    def sim_check(case_dir, result, params):
        problems = model_exception_problems(case_dir, result)
        if any(fields[1] == 'X' for fields in map(str.split, result.log)):
            problems.append('the model raised an exception')
        events = trace(case_dir)
        for name, region, edges in checks:
            slow = flow_problems(events, region, edges)
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[zero_backedge_arg(pairs), '+commit_trace'])
