from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, line_bytes, nops, program, \
    sim_lines

OLD_STEP, NEW_STEP = 1, 100
STRAIGHT = 24     # patched one-op packets after the halt trigger outside loops
BODY = 12         # one-op packets of the loop body
COUNT = 4
STEPS = (0, 1, 3)
# (body packet that triggers the halt, its commit that does, steps after the patch)
IN_LOOP = [(2, 1, 0), (6, 1, 2), (5, 2, 0), (BODY - 1, 2, 1), (9, 3, 3), (BODY - 1, COUNT, 0)]


def halt_arg(halts):
    """+halt_at for (trigger pc, count, steps, patched address, patched bytes) entries."""
    return '+halt_at=' + ','.join(f'{pc:x}:{count}:{steps}:{address:x}:{size:x}'
                                  for pc, count, steps, address, size in halts)


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    halts = []   # (trigger label, count, steps, first patched label, patched bytes)

    def patched(label, reg, k):
        prog.label(label)
        emit(prog, isa.addi(reg, reg, NEW_STEP + k))
        olds.append((label, isa.addi(reg, reg, OLD_STEP + k)))

    # OUTSIDE LOOPS
    # The halt lands a packet or two after its trigger, with the lines after
    # it already read into the fetch buffer. A debugger patches those lines
    # while the core is halted, and the resume or step that leaves the halt
    # is a redirect after the write, so every packet from there on must run
    # the new words.
    for steps in STEPS:
        name = f'straight_{steps}'
        align(prog)
        prog.label(f'{name}_trigger')
        emit(prog, isa.nop())
        for k in range(STRAIGHT):
            patched(f'{name}_{k}', 20 + k % 4, k)
        size = (STRAIGHT * 4 + 4 + line - 1) // line * line
        halts.append((f'{name}_trigger', 1, steps, f'{name}_trigger', size))

    # INSIDE A LOOP
    # The halt lands in the first pass or a later one, or at the back-edge.
    # A packet that a pass reaches at the slot where it was recorded runs its
    # recorded words while LOOP0 covers it, and the packets that had not been
    # recorded before the halt are read after the redirect and run the new
    # words in this and every later pass. The packets after the loop are
    # patched as well and run the new words.
    for trigger, count, steps in IN_LOOP:
        name = f'loop_{trigger}_{count}_{steps}'
        align(prog)
        prog.label(f'{name}_patch')
        emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        nops(prog, 2)
        for k in range(BODY):
            patched(f'{name}_{k}', 24 + k % 4, k)
        for k in range(4):
            patched(f'{name}_after_{k}', 28, k)
        align(prog)
        size = prog.addr - prog.labels[f'{name}_patch']
        halts.append((f'{name}_{trigger}', count, steps, f'{name}_patch', size))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    halt = halt_arg((labels[trigger], count, steps, labels[first], size)
                    for trigger, count, steps, first, size in halts)

    def sim_check(case_dir, result, params):
        problems = []
        stopped = len(sim_lines(case_dir, 'tb control: halted'))
        written = len(sim_lines(case_dir, 'tb control: ITCM rewrite'))
        stepped = len(sim_lines(case_dir, 'tb control: step'))
        if (stopped, written) != (len(halts), len(halts)):
            problems.append(f'{stopped} halts and {written} ITCM rewrites, expected {len(halts)}')
        if stepped != sum(entry[2] for entry in halts):
            problems.append(f'{stepped} steps ran, expected {sum(entry[2] for entry in halts)}')

        # Each halt must be left after its patch was written and before the
        # next packet committed, so that the check of the words means something.
        events = [line.split()[1:] for line in result.log if line.split()[1] in ('W', 'H')]
        kinds = [' '.join(fields[:2]) if fields[0] == 'H' else 'W' for fields in events]
        expected = []
        for _, _, steps, _, _ in halts:
            expected += ['H halt', 'W'] + ['H step', 'H halt'] * steps + ['H run']
        if kinds != expected:
            problems.append(f'halt and write lines {kinds}, expected {expected}')
        return problems

    return Case(prog, sim_check=sim_check, plusargs=[old, halt])
