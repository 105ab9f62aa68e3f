from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, delay_fault, emit, fault_log_check, fault_operands, \
    finish, line_bytes, program, retrying_handler, trace

LOG = 0x3000
COLLISION, MISALIGNED = 2, 3


def build(params):
    prog = program(params)

    # RETE from the handler re-arms the register branch.
    retrying_handler(prog, params)

    emit(prog, isa.movk(18, LOG))
    cases = []

    # Each fault sits in the packet right after the BR, with nothing to hold
    # either of them, so the exception is raised in the cycle after the BR
    # commits.
    def case(name, kind, slot, fault):
        target = f'{name}_target'
        fault_operands(prog)
        emit(prog, isa.Ref(lambda address, labels: isa.movk(16, labels[target] - 8),
                           f'movk {target}'))
        emit(prog, isa.addi(16, 16, 8))
        prog.label(name)
        if kind == 'new':
            branch = [isa.br(17, n=True), isa.addi(17, 16, 0)]
        elif kind == 'register':
            branch = [isa.br(16)]
        else:
            branch = [isa.b(target)]
        delay_fault(prog, name, branch, slot, fault)
        cases.append((name, slot))

    misaligned = [isa.ld(1, 12, 0), isa.addi(9, 9, 1)]
    collision = [isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3))]
    expected = []
    for kind in ('register', 'new', 'immediate'):
        case(f'{kind}_first', kind, 1, misaligned)
        expected.append((f'{kind}_first', MISALIGNED, 3))
        case(f'{kind}_collision', kind, 1, collision)
        expected.append((f'{kind}_collision', COLLISION, 3))
        case(f'{kind}_second', kind, 2, misaligned)
        expected.append((f'{kind}_second', MISALIGNED, 2))
    for register in (11, 12, 13, 14, 15):
        emit(prog, isa.st(register, 18, 1, pi=True))
    finish(prog)
    labels = prog.labels
    entry = EXC_ENTRY * line_bytes(params)

    # The exception entry and the target after the re-arm are the next packets
    # that commit.
    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        problems = []
        for name, slot in cases:
            fault = labels[f'{name}_fault']
            hits = [index for index, (_, kind, _, pc) in enumerate(events)
                    if kind == 'exception' and pc == fault]
            if len(hits) != 1:
                problems.append(f'{name}: {len(hits)} exceptions at {fault:08x}')
                continue
            after = [pc for _, kind, _, pc in events[hits[0] + 1:] if kind == 'commit']
            if not after or after[0] != entry:
                problems.append(f'{name}: {after[0] if after else None} committed after the '
                                f'exception, expected the entry at {entry:08x}')
            landing = [pc for pc in after if pc == labels[f'{name}_target'] or pc == fault]
            if landing[:2] != [fault, labels[f'{name}_target']]:
                problems.append(f'{name}: the re-armed branch did not land on its target')
        return problems

    return Case(prog, check=fault_log_check(prog, LOG, expected), sim_check=sim_check, plusargs=['+commit_trace'])
