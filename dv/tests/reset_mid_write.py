from dv.model import isa
from dv.tests.common import BOOT, Case, const, emit, finish, load_vectors, nops, pattern, \
    program, trace

TRAFFIC = (0x8000, 0x400)
GUARDS = ((0x0000, 0x800), (0x1c00, 0x400), (0x9000, 0x1000))  # written by nothing
OFFSETS = (90, 30, 60, 75)  # percent of the period after the edge, by seed


def body(prog, params):
    """Stores in every packet of a loop: word, byte and halfword stores, aligned
    vector stores and vector stores off every bank boundary."""
    vbytes = params['vlen'] // 8
    load_vectors(prog, params, 30, 0x7000, (1, 2))
    const(prog, 1, 0x5A5A0001)
    const(prog, 10, 0x1000)
    const(prog, 12, 0x1400)
    const(prog, 14, 0x1800)
    const(prog, 11, 0x2000)
    const(prog, 13, 0x4003)
    emit(prog, isa.loopi(1, 'outer', 'end', 8))
    nops(prog, 2)
    prog.label('outer')
    emit(prog, isa.loopi(0, 'inner', 'end', 8))
    nops(prog, 2)
    prog.label('inner')
    emit(prog, isa.addi(1, 1, 3), isa.st(1, 10, 1, pi=True), isa.vst(1, 11, vbytes // 4, e=2, pi=True))
    emit(prog, isa.st(1, 12, 5, size=0, pi=True), isa.vst(2, 13, vbytes // 4, e=2, pi=True))
    prog.label('end')
    emit(prog, isa.st(1, 14, 3, size=1, pi=True))


def guard_problems(dtcm, what):
    problems = []
    for base, size in GUARDS:
        found = dtcm[base:base + size]
        if found != pattern(size, base):
            offset = next(k for k in range(size) if found[k] != pattern(size, base)[k])
            problems.append(f'{what}: byte {base + offset:08x} of a region no write targets changed')
    return problems


def guarded_program(params):
    """The store loop, with the guard regions filled with their pattern."""
    prog = program(params)
    for base, size in GUARDS:
        prog.data(base, pattern(size, base))
    body(prog, params)
    finish(prog)
    return prog


def dump_problems(case_dir, params):
    from dv.run_tests import read_dump
    try:
        return guard_problems(read_dump(case_dir / 'dtcm_out.hex', params['dtcm_bytes']),
                              'DTCM after the run')
    except (OSError, ValueError) as error:
        return [f'DTCM dump: {error}']


def restart_problems(case_dir, labels, counts, expected):
    """Problems unless the program started a number of times in counts and the
    packet before its second start lies in the store loop."""
    commits = [pc for _, kind, _, pc in trace(case_dir) if kind == 'commit']
    starts = [index for index, pc in enumerate(commits) if pc == BOOT]
    if len(starts) not in counts:
        return [f'the program started {len(starts)} times, expected {expected}']
    last = commits[starts[1] - 1]
    if not labels['inner'] <= last <= labels['end']:
        return [f'the reset came after the packet at {last:08x}, outside the store loop']
    return []


def reset_case(prog, seed, offsets, sim_check, *plusargs):
    return Case(prog, traffic=TRAFFIC,
                check=lambda dtcm, params: guard_problems(dtcm, 'model DTCM'),
                sim_check=sim_check,
                plusargs=['+commit_trace', f'+reset_at={40 + 23 * seed}',
                          f'+reset_offset={offsets[(seed - 1) % len(offsets)]}', *plusargs])


def build(params, seed=1):
    prog = guarded_program(params)

    def sim_check(case_dir, result, params):
        return dump_problems(case_dir, params) + \
            restart_problems(case_dir, prog.labels, (2,), 'twice')

    return reset_case(prog, seed, OFFSETS, sim_check)
