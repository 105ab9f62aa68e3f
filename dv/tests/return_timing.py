from dv.model import isa
from dv.tests.common import Case, align, collision_at, const, emit, expect_words, fault_operands, \
    finish, label_address, line_bytes, nops, program, retrying_handler, trace, wide_packet

VECTOR_BASE = 0x5000
LOG = 0x3000
COLLISION = 2
RUN = 6          # whole-line packets after each target, ordered but not timed
# A fetched return target enters EX1 4 cycles after the return commits, after
# its three delay packets in the three cycles before (Architecture, Commit).
# Nothing in these packets can hold EX1 (Architecture, Pipeline), so each
# commits in its first EX1 cycle.
RETURN_EX1 = 4
FAR = 0x400      # far enough that no fetch line of the target is held when the return commits
SAVED = {'reti': 'irp', 'retn': 'nrp', 'rete': 'epc'}


def timed_returns(params, rearm):
    """The plain and EBD-0 exception returns, or with rearm the RETEs that re-arm a branch."""
    prog = program(params)
    ops = params['issue_w']
    vbytes = params['vlen'] // 8
    line = line_bytes(params)
    main = params['itcm_bytes'] // 2  # the returns, with the backward targets below them

    retrying_handler(prog, params)

    emit(prog, isa.b('main'))
    nops(prog, 3)
    backward = prog.addr + FAR
    prog.at(main)
    prog.label('main')
    const(prog, 20, VECTOR_BASE)
    const(prog, 21, VECTOR_BASE + vbytes)
    const(prog, 18, LOG)
    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))
    emit(prog, isa.movk(19, 0))
    emit(prog, isa.mvc_to('ebd', 19))

    returns = []   # (return label, target label)
    faults = []    # case labels
    rearms = []    # (case label, owed packets)
    targets = []   # (case label, target label, offset, size, direction)
    expected_log = []   # (case label, EBD, target label or None for EBT 0)
    if not rearm:
        # PLAIN RETURNS
        # Each case saves a far target at op offset k of its line in the return
        # register, then runs the return in straight-line code with three one-op
        # delay packets. The target is one op or a whole line (crossing into the
        # next line when k > 0).
        for kind in ('reti', 'retn', 'rete'):
            for direction in ('forward', 'backward'):
                for offset in range(ops):
                    for size in (1, ops):
                        name = f'{kind}_{direction}_{offset}_{size}'
                        goal = f'{name}_target'
                        label_address(prog, 16, goal)
                        emit(prog, isa.mvc_to(SAVED[kind], 16))
                        for _ in range(4):
                            emit(prog, isa.addi(5, 5, 1))
                        prog.label(name)
                        emit(prog, getattr(isa, kind)())
                        for k in range(3):
                            emit(prog, isa.addi(6 + k, 6 + k, 1))
                        emit(prog, isa.addi(9, 9, 1))  # skipped
                        prog.label(f'{name}_back')
                        emit(prog, isa.addi(10, 10, 1))
                        returns.append((name, goal))
                        targets.append((name, goal, offset, size, direction))

        # EXCEPTION RETURNS
        # A two-op packet outside any shadow raises a write collision at op offset
        # k of its line, and RETE of the handler returns to it with EBD 0.
        for offset in range(ops):
            name = f'fault_{offset}'
            collision_at(prog, line, offset, f'{name}_fault')
            prog.label(f'{name}_next')
            emit(prog, isa.addi(10, 10, 1))
            faults.append(name)
            expected_log.append((name, 0, None))
    else:
        # RE-ARMED BRANCHES
        # A B or BR whose delay packet number position raises a write collision,
        # so EBD is 4 - position. The faulting packet sits at op offset k of its
        # line, two ops wide, and the branch target far away at the same offset.
        for kind in ('b', 'br'):
            for position in (1, 2, 3):
                for offset in range(ops):
                    name = f'{kind}_delay{position}_{offset}'
                    goal = f'{name}_target'
                    fault_operands(prog)
                    if kind == 'br':
                        label_address(prog, 16, goal)
                    for _ in range(4):
                        emit(prog, isa.addi(5, 5, 1))
                    while (prog.addr + 4 * position) % line != 4 * offset:
                        emit(prog, isa.nop())
                    prog.label(name)
                    emit(prog, isa.b(goal) if kind == 'b' else isa.br(16))
                    for slot in (1, 2, 3):
                        prog.label(f'{name}_delay{slot}')
                        if slot == position:
                            prog.label(f'{name}_fault')
                            emit(prog, isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3)))
                        else:
                            emit(prog, isa.addi(10 + slot, 10 + slot, 1))
                    emit(prog, isa.addi(14, 14, 1))  # skipped
                    prog.label(f'{name}_back')
                    emit(prog, isa.addi(10, 10, 1))
                    rearms.append((name, 4 - position))
                    expected_log.append((name, 4 - position, goal))
                    direction = 'forward' if offset % 2 else 'backward'
                    targets.append((name, goal, offset, ops, direction))

    finish(prog)
    straight_end = prog.addr

    # targets, forward ones above the code and backward ones below it
    forward = (straight_end + FAR) // line * line
    runs = {}      # target label -> addresses of the target and the packets after it
    for name, goal, offset, size, direction in targets:
        where = forward if direction == 'forward' else backward
        prog.at(where)
        nops(prog, offset)
        prog.label(goal)
        runs[goal] = [emit(prog, *wide_packet(params, size))]
        for _ in range(RUN):
            runs[goal].append(emit(prog, *wide_packet(params, ops)))
        emit(prog, isa.b(f'{name}_back'))
        nops(prog, 3)
        align(prog)
        if direction == 'forward':
            forward = prog.addr + line
        else:
            backward = prog.addr + line
    if backward > main:
        raise ValueError('backward targets run into the returns')

    labels = prog.labels
    handler_return = labels['exception_return']

    def log_check(dtcm, params):
        logged = []
        for name, owed, goal in expected_log:
            logged += [COLLISION, owed, labels[goal] if goal else 0, labels[f'{name}_fault']]
        return expect_words(dtcm, LOG, logged, 'ECAUSE, EBD, EBT and EPC')

    def return_problems(name, commits, index, target, delay):
        """The return committed at commits[index], its delay packets and its target."""
        cycle = commits[index][0]
        after = commits[index + 1:index + 5]
        if [pc for _, pc in after] != delay + [target]:
            return [f'{name}: {[hex(pc) for _, pc in after]} after the return, expected '
                    f'{[hex(pc) for pc in delay + [target]]}']
        expected = [cycle + 1, cycle + 2, cycle + 3, cycle + RETURN_EX1]
        found = [c for c, _ in after]
        if found != expected:
            return [f'{name}: return committed in cycle {cycle}, then '
                    f'{[c - cycle for c in found]} cycles later, expected '
                    f'{[c - cycle for c in expected]}']
        return []

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
        problems = []

        for name, goal in returns:
            at = labels[name]
            found = [index for index, (_, pc) in enumerate(commits) if pc == at]
            if len(found) != 1:
                problems.append(f'{name}: committed {len(found)} times')
                continue
            index = found[0]
            problems += return_problems(name, commits, index, labels[goal],
                                        [at + 4, at + 8, at + 12])
            run = [pc for _, pc in commits[index + 4:index + 4 + len(runs[goal])]]
            if run != runs[goal]:
                problems.append(f'{name}: the packets after the target ran out of order')

        # RETE is the fourth commit before the faulting packet runs again
        def retry_index(name):
            fault = labels[f'{name}_fault']
            raised = [index for index, (_, kind, _, pc) in enumerate(events)
                      if kind == 'exception' and pc == fault]
            if len(raised) != 1:
                problems.append(f'{name}: {len(raised)} exceptions at {fault:08x}')
                return None
            cycle = events[raised[0]][0]
            retry = next((index for index, (at, pc) in enumerate(commits)
                          if at > cycle and pc == fault), None)
            if retry is None or retry < 4 or commits[retry - 4][1] != handler_return:
                problems.append(f'{name}: the faulting packet did not run again right after '
                                f'the delay packets of RETE')
                return None
            problems.extend(return_problems(name, commits, retry - 4, fault,
                                            [handler_return + 4, handler_return + 8,
                                             handler_return + 12]))
            return retry

        for name in faults:
            retry = retry_index(name)
            if retry is not None and commits[retry + 1:retry + 2] and \
                    commits[retry + 1][1] != labels[f'{name}_next']:
                problems.append(f'{name}: {commits[retry + 1][1]:08x} after the faulting '
                                f'packet, expected {labels[f"{name}_next"]:08x}')

        for name, owed in rearms:
            goal = labels[f'{name}_target']
            retry = retry_index(name)
            if retry is None:
                continue

            # the branch's last EBD delay packets, then its target (Instruction set,
            # Interrupts and exceptions)
            rest = [labels[f'{name}_delay{slot}'] for slot in range(5 - owed, 4)]
            landing = [pc for _, pc in commits[retry + 1:retry + owed + 1]]
            if landing != rest + [goal]:
                problems.append(f'{name}: {[hex(pc) for pc in landing]} after the faulting '
                                f'packet, expected {[hex(pc) for pc in rest + [goal]]}')
            expected = runs[f'{name}_target']
            run = [pc for _, pc in commits[retry + owed:retry + owed + len(expected)]]
            if run != expected:
                problems.append(f'{name}: the packets after the re-armed target ran out of order')
        return problems

    return Case(prog, check=log_check, sim_check=sim_check, plusargs=['+commit_trace'])


def build(params):
    return timed_returns(params, rearm=False)
