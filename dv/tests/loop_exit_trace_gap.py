from dv.model import isa
from dv.tests.common import Case, align, backedge_problems, emit, finish, nops, program, trace

BODY = 16
COUNT = 5
SKIP_TO = 12   # the first pass branches from packet 3 to here
NEW_END = 6    # the third delay packet of that branch
AFTER = 6      # packets after the new end that must follow one a cycle


def build(params):
    prog = program(params)
    edges = []
    runs = []  # (new end, labels that must commit one a cycle after it)

    # The first pass takes a branch inside the body, so packets 7 to 11 are
    # never captured. The second pass moves the end to packet 6 and no longer
    # branches, so the exit from packet 6 runs through the packets the first
    # pass skipped.
    for n in (0, 1):
        for pad in range(4):
            name = f'gap{n}_{pad}'
            emit(prog, isa.movk(24, 0))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(9, labels[f'{name}_{NEW_END}']), f'movk {name}'))
            align(prog)
            nops(prog, pad)
            emit(prog, isa.loopi(n, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.cmpi(2, 24, 0, 'eq'))
                elif k == 1:
                    emit(prog, isa.cmpi(1, 24, 1, 'eq'))
                elif k == 2:
                    emit(prog, isa.addi(24, 24, 1), isa.mvc_to(f'le{n}', 9, g=('p', 1)))
                elif k == 3:
                    emit(prog, isa.b(f'{name}_{SKIP_TO}', g=('p', 2)))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(9, 9, 1))
            edges += [(f'{name}_{BODY - 1}', f'{name}_0'), (f'{name}_{NEW_END}', f'{name}_0')]
            runs.append((f'{name}_{NEW_END}',
                         [f'{name}_{k}' for k in range(NEW_END + 1, NEW_END + 1 + AFTER)]))
    finish(prog)

    labels = prog.labels

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
        problems = []
        pairs = {(labels[end], labels[start]) for end, start in edges}
        found, seen = backedge_problems(events, pairs)
        problems += found
        for end, path in runs:
            expected = [labels[end]] + [labels[name] for name in path]
            starts = [index for index in range(len(commits) - len(expected))
                      if [pc for _, pc in commits[index:index + len(expected)]] == expected]
            if len(starts) != 1:
                problems.append(f'exit from {end}: seen {len(starts)} times, expected once')
                continue
            cycles = [cycle for cycle, _ in commits[starts[0]:starts[0] + len(expected)]]
            gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
            if any(gap != 1 for gap in gaps):
                problems.append(f'exit from {end} and the packets after it took {gaps} cycles, '
                                'expected 1 each')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=['+commit_trace'])
