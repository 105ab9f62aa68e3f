from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, collision_at, emit, finish, line_bytes, program, \
    retrying_handler, trace

LOG = 0x3000
# Exception entry redirects F0 to the vector line in the take cycle, so the
# entry's first packet enters EX1 4 cycles later, as a fetched return target
# does after its commit (Architecture, Commit).
ENTRY_EX1 = 4


def build(params):
    prog = program(params)
    ops = params['issue_w']
    line = line_bytes(params)
    retrying_handler(prog, params)
    emit(prog, isa.b('main'))
    for _ in range(3):
        emit(prog, isa.nop())
    prog.at(params['itcm_bytes'] // 2)
    prog.label('main')
    emit(prog, isa.movk(18, LOG))

    # WRITE COLLISIONS
    # A two-op packet outside any shadow faults at op offset k of its line.
    faults = []
    for offset in range(ops):
        name = f'fault_{offset}'
        collision_at(prog, line, offset, name)
        emit(prog, isa.addi(10, 10, 1))
        faults.append(name)
    finish(prog)

    labels = prog.labels
    entry = EXC_ENTRY * line

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        problems = []
        for name in faults:
            raised = [index for index, (_, kind, _, pc) in enumerate(events)
                      if kind == 'exception' and pc == labels[name]]
            if len(raised) != 1:
                problems.append(f'{name}: {len(raised)} exceptions')
                continue
            cycle = events[raised[0]][0]
            first = next(((at, pc) for at, kind, _, pc in events[raised[0] + 1:]
                          if kind == 'commit'), None)
            if first is None or first[1] != entry:
                problems.append(f'{name}: the vector entry did not commit first after the fault')
            elif first[0] - cycle != ENTRY_EX1:
                problems.append(f'{name}: exception taken in cycle {cycle}, vector entry '
                                f'committed {first[0] - cycle} cycles later, expected {ENTRY_EX1}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
