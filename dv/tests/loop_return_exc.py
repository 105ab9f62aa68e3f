from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, align, backedge_problems, const, emit, finish, nops, \
    program, read_words, trace, vector_entry

LOG = 0x3000
MISALIGNED_ADDRESS = 0x502
OUTER = 3
INNER = 3
FLAG = 8  # PRED bit 3 is p3, which guards the faulting op

# (name, inner body, outer packets after the inner end, faulting packet, branch, outer pass)
# The body's packet 0 counts the inner passes. A branch sits in packet 1, so
# the inner end packet is its second or third delay packet, and the body is at
# least 4 packets so that the next pass's branch is outside its shadow.
CASES = [
    ('one_first', 1, 0, ('inner', 0), False, 1),
    ('one_last', 1, 0, ('inner', 0), False, OUTER),
    ('one_tail', 1, 2, ('inner', 0), False, OUTER),
    ('one_outer', 1, 2, ('tail', 1), False, OUTER),
    ('three_middle', 3, 0, ('inner', 1), False, 2),
    ('three_end', 3, 0, ('inner', 2), False, OUTER),
    ('three_end_first', 3, 2, ('inner', 2), False, 1),
    ('three_outer', 3, 2, ('tail', 0), False, OUTER),
    ('branch_first_delay', 4, 0, ('inner', 2), True, OUTER),
    ('branch_end', 4, 0, ('inner', 3), True, OUTER),
    ('branch_end_third', 5, 2, ('inner', 2), True, OUTER),
    ('branch_tail', 4, 2, ('inner', 2), True, OUTER),
    ('branch_early', 4, 2, ('inner', 3), True, 1),
]


def schedule(body, extra, fault):
    """Roles of the packets in execution order for one block: ('count',), ('fault',) or None."""
    order = []
    for _ in range(OUTER):
        order += [None] * 3
        for _ in range(INNER):
            for k in range(body):
                roles = []
                if k == 0:
                    roles.append('count')
                if fault == ('inner', k):
                    roles.append('fault')
                order.append(roles)
        for k in range(extra):
            order.append(['fault'] if fault == ('tail', k) else [])
    return order


def first_value(body, extra, fault, outer_pass):
    """Start value of the pass counter that makes the fault fire first in the last inner
    pass (or the tail) of outer pass outer_pass, and never again after the handler moved
    the counter on; the counter is copied to PRED once a pass, so p3 is bit 3 of its
    value one pass late."""
    order = schedule(body, extra, fault)
    per_outer = len(order) // OUTER
    for start in range(FLAG + 1):
        counter, pred, faults = start, 0, []
        for index, roles in enumerate(order or []):
            roles = roles or []
            if 'fault' in roles and pred & FLAG:
                faults.append(index)
                counter += FLAG
                pred &= ~FLAG
            if 'count' in roles:
                pred, counter = counter, counter + 1
        if len(faults) != 1:
            continue
        index = faults[0]
        pass_index = index // per_outer + 1
        inside = index % per_outer
        last_inner = 3 + (INNER - 1) * body <= inside
        if pass_index == outer_pass and (fault[0] == 'tail' or last_inner):
            return start
    raise ValueError(f'no counter start puts the fault at {fault} in outer pass {outer_pass}')


def build(params):
    prog = program(params)

    # The handler logs EPC, LC0, LC1 and EBD, moves the pass counter past the
    # flag and clears p3, runs its own LOOP0 and returns with RETE.
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    for register, source in ((20, 'epc'), (21, 'lc0'), (22, 'lc1'), (23, 'ebd')):
        emit(prog, isa.mvc_from(register, source))
    for register in (20, 21, 22, 23):
        emit(prog, isa.st(register, 18, 1, pi=True))
    emit(prog, isa.addi(10, 10, FLAG))
    emit(prog, isa.cmpi(3, 0, 0, 'ne'))
    emit(prog, isa.mvc_from(24, 'ls0'))
    emit(prog, isa.mvc_from(25, 'le0'))
    emit(prog, isa.loopi(0, 'handler_loop', 'handler_loop_end', 3))
    nops(prog, 2)
    prog.label('handler_loop')
    emit(prog, isa.addi(26, 26, 1))
    prog.label('handler_loop_end')
    emit(prog, isa.addi(27, 27, 1))
    emit(prog, isa.mvc_to('lc0', 21))
    emit(prog, isa.mvc_to('ls0', 24))
    emit(prog, isa.mvc_to('le0', 25))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)

    const(prog, 18, LOG)
    const(prog, 13, MISALIGNED_ADDRESS)
    edges = [('handler_loop_end', 'handler_loop')]

    def faulting(name):
        prog.label(f'{name}_fault')
        return [isa.ld(11, 13, 0, g=('p', 3))]

    for name, body, extra, fault, branch, outer_pass in CASES:
        emit(prog, isa.movk(10, first_value(body, extra, fault, outer_pass)))
        emit(prog, isa.movk(12, 0))
        emit(prog, isa.mvc_to('pred', 12))
        align(prog)
        emit(prog, isa.loopi(1, f'{name}_outer', f'{name}_outer_end', OUTER))
        nops(prog, 2)
        prog.label(f'{name}_outer')
        emit(prog, isa.loopi(0, f'{name}_inner', f'{name}_inner_end', INNER))
        nops(prog, 2)
        prog.label(f'{name}_inner')
        for k in range(body):
            ops = []
            if k == 0:
                ops += [isa.addi(10, 10, 1), isa.mvc_to('pred', 10)]
            elif branch and k == 1:
                ops += [isa.b(f'{name}_out', g=('p', 3))]
            else:
                ops += [isa.addi(3 + k, 3 + k, 1)]
            if fault == ('inner', k):
                ops += faulting(name)
            if k == body - 1:
                prog.label(f'{name}_inner_end')
                if extra == 0:
                    prog.label(f'{name}_outer_end')
            emit(prog, *ops)
        for k in range(extra):
            ops = [isa.addi(7 + k, 7 + k, 1)]
            if fault == ('tail', k):
                ops += faulting(name)
            if k == extra - 1:
                prog.label(f'{name}_outer_end')
            emit(prog, *ops)
        emit(prog, isa.addi(9, 9, 1))
        emit(prog, isa.addi(9, 9, 1))
        emit(prog, isa.addi(9, 9, 1))
        prog.label(f'{name}_out')
        emit(prog, isa.addi(9, 9, 1))
        edges += [(f'{name}_inner_end', f'{name}_inner'), (f'{name}_outer_end', f'{name}_outer')]
    finish(prog)
    labels = prog.labels

    def check(dtcm, params):
        entries = read_words(dtcm, LOG, 4 * len(CASES))
        problems = []
        for index, (name, body, extra, fault, branch, outer_pass) in enumerate(CASES):
            epc, inner_count, outer_count, owed = entries[4 * index:4 * index + 4]
            if epc != labels[f'{name}_fault']:
                problems.append(f'{name}: EPC {epc:08x}, the fault is at '
                                f'{labels[f"{name}_fault"]:08x}')
                continue
            last_outer = outer_pass == OUTER
            if (outer_count == 1) != last_outer or (fault[0] == 'inner' and inner_count != 1):
                problems.append(f'{name}: LC0 {inner_count} and LC1 {outer_count} at the fault')
            if owed != (3 if branch and fault[1] == 2 else 2 if branch else 0):
                problems.append(f'{name}: EBD {owed}')
        return problems

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        pairs = {(labels[end], labels[start]) for end, start in edges}
        problems, taken = backedge_problems(events, pairs)
        faults = [pc for _, kind, _, pc in events if kind == 'exception']
        if len(faults) != len(CASES):
            problems.append(f'{len(faults)} exceptions for {len(CASES)} cases')
        return problems[:12]

    return Case(prog, check=check, sim_check=sim_check, plusargs=['+commit_trace'])
