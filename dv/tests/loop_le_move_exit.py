from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, finish, nops, program, trace
from dv.tests.loop_exit_refetch import exit_problems

BODY = 16   # one-op packets, so the body covers several fetch lines
COUNT = 5
MOVED_TO = {'earlier': 7, 'later': 15}  # packet that becomes the end
FIRST_END = {'earlier': 15, 'later': 7}


def build(params):
    prog = program(params)
    exits = []  # (end label, exit label)
    edges = []  # (end label, start label)

    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))

    def body_packet(name, k):
        prog.label(f'{name}_{k}')
        emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))

    # One loop whose end moves in its second pass, after the first pass has
    # captured the body. r24 counts passes through packet 7, so that the move
    # is guarded by a predicate that only the second pass sets.
    for n in (0, 1):
        for kind in ('earlier', 'later'):
            for pad in (0, 1, 3):
                name = f'single{n}_{kind}_{pad}'
                emit(prog, isa.movk(24, 0))
                emit(prog, isa.Ref(lambda address, labels, name=name, kind=kind:
                                   isa.movk(25, labels[f'{name}_{MOVED_TO[kind]}']),
                                   f'movk {name}'))
                align(prog)
                nops(prog, pad)
                emit(prog, isa.loopi(n, f'{name}_0', f'{name}_{FIRST_END[kind]}', COUNT))
                nops(prog, 2)
                prog.label(f'{name}_0')
                emit(prog, isa.cmpi(1, 24, 1, 'eq'))
                prog.label(f'{name}_1')
                emit(prog, isa.mvc_to(f'le{n}', 25, g=('p', 1)))
                for k in range(2, BODY):
                    if k == 7:
                        prog.label(f'{name}_7')
                        emit(prog, isa.addi(24, 24, 1))
                    else:
                        body_packet(name, k)
                prog.label(f'{name}_{BODY}')
                emit(prog, isa.addi(9, 9, 1))
                for end in (FIRST_END[kind], MOVED_TO[kind]):
                    edges.append((f'{name}_{end}', f'{name}_0'))
                exits.append((f'{name}_{MOVED_TO[kind]}', f'{name}_{MOVED_TO[kind] + 1}'))

    # An inner LOOP0 inside an outer LOOP1 whose end moves earlier in the
    # second outer pass, so the outer loop falls through from the new end.
    for pad in (0, 2):
        name = f'nested_{pad}'
        emit(prog, isa.movk(24, 0))
        emit(prog, isa.Ref(lambda address, labels, name=name: isa.movk(25, labels[f'{name}_7']),
                           f'movk {name}'))
        align(prog)
        nops(prog, pad)
        emit(prog, isa.loopi(1, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        nops(prog, 2)
        prog.label(f'{name}_0')
        emit(prog, isa.loopi(0, f'{name}_3', f'{name}_4', 3))
        prog.label(f'{name}_1')
        emit(prog, isa.cmpi(1, 24, 1, 'eq'))
        prog.label(f'{name}_2')
        emit(prog, isa.mvc_to('le1', 25, g=('p', 1)))
        for k in range(3, BODY):
            if k == 7:
                prog.label(f'{name}_7')
                emit(prog, isa.addi(24, 24, 1))
            else:
                body_packet(name, k)
        emit(prog, isa.addi(9, 9, 1))
        edges += [(f'{name}_4', f'{name}_3'), (f'{name}_7', f'{name}_0'),
                  (f'{name}_{BODY - 1}', f'{name}_0')]
        exits += [(f'{name}_4', f'{name}_5'), (f'{name}_7', f'{name}_8')]
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        problems, measured = exit_problems(events, labels, exits)
        missing = [name for _, name in exits if name not in measured]
        if missing:
            problems.append(f'exits not measured: {" ".join(missing)}')
        pairs = {(labels[end], labels[start]) for end, start in edges}
        found, seen = backedge_problems(events, pairs)
        problems += found
        problems += [f'back-edge {end} to {start} never taken' for end, start in edges
                     if (labels[end], labels[start]) not in seen]
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
