from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, itcm_old_arg, itcm_rewrite_arg, \
    line_bytes, nops, program, rewrite_count_problems, sim_lines

COUNT = 5
WAIT = 80
OLD_STEP, NEW_STEP = 1, 100
FIXED_BEATS, FIXED_BURSTS = 16, 4
STREAM_LEAD = 30  # wait-loop passes left when the FIXED writes start
STREAMS = 3
AXI_LATENCY = 60
BUS = 0x80000000


def build(params):
    prog = program(params)
    line = line_bytes(params)
    patched = []
    rewrites = []
    fixed = []

    def line_of(address):
        return address // line

    def filler(until):
        while prog.addr < until:
            emit(prog, isa.addi(6, 6, 1))

    # The DMA writes line L while a wait loop runs ahead of it. The loop set up
    # after the write holds a B whose delay packets run into L, starting with
    # delay packet 1, 2 or 3, so that a delay packet can be read from the old
    # copy after the B has committed. The written step is guarded off in the
    # first pass, which may run the old words, and every later pass must run
    # the new ones. The B is taken or not, and lands on the packet after its
    # shadow either way.
    for first_in_line in (1, 2, 3):
        for taken in (False, True):
            name = f'd{first_in_line}_{"taken" if taken else "fall"}'
            emit(prog, isa.movk(24, 0))
            emit(prog, isa.cmpi(4, 24, 0, 'eq' if taken else 'ne'))
            align(prog)
            prog.label(f'{name}_trigger')
            emit(prog, isa.nop())
            emit(prog, isa.loopi(0, 3, 0, WAIT))
            nops(prog, 2)
            emit(prog, isa.nop())

            emit(prog, isa.loopi(0, f'{name}_start', f'{name}_end', COUNT))
            nops(prog, 2)
            prog.label(f'{name}_start')
            emit(prog, isa.addi(24, 24, 1))
            emit(prog, isa.cmpi(3, 24, 2, 'ge'))
            target = line_of(prog.addr) + 2
            filler(target * line - 4 * first_in_line)
            emit(prog, isa.b(f'{name}_landing', g=('p', 4)))
            for k in range(1, 4):
                if k == first_in_line:
                    patched.append((prog.addr, isa.addi(20, 20, OLD_STEP, g=('p', 3))))
                    emit(prog, isa.addi(20, 20, NEW_STEP, g=('p', 3)))
                else:
                    emit(prog, isa.addi(10 + k, 10 + k, 1))
            prog.label(f'{name}_landing')
            filler((target + 1) * line)
            prog.label(f'{name}_end')
            emit(prog, isa.addi(10, 10, 1))
            emit(prog, isa.nop())
            rewrites.append((f'{name}_trigger', target * line))

    # Narrow FIXED bursts rewrite the start line of a loop with its own words
    # from late in the wait loop on. The setup packet also loads over the
    # master port, so it waits in EX1 while the start packet is fetched again
    # and the DMA keeps marking the line.
    const(prog, 27, BUS)
    for stream in range(STREAMS):
        name = f'stream_{stream}'
        emit(prog, isa.movk(4, 0))
        emit(prog, isa.cmpi(4, 4, 0, 'eq'))
        align(prog)
        emit(prog, isa.nop())
        emit(prog, isa.loopi(0, 3, 0, WAIT))
        nops(prog, 2)
        prog.label(f'{name}_wait')
        emit(prog, isa.nop())
        target = line_of(prog.addr + 12) + 1
        filler(target * line - 12)
        emit(prog, isa.loopi(0, f'{name}_start', f'{name}_end', COUNT), isa.ld(26, 27, 0))
        nops(prog, 2)
        prog.label(f'{name}_start')
        emit(prog, isa.addi(25, 25, 1))
        emit(prog, isa.b(f'{name}_landing', g=('p', 4)))
        for k in range(1, 4):
            emit(prog, isa.addi(10 + k, 10 + k, 1))
        prog.label(f'{name}_landing')
        filler((target + 1) * line)
        prog.label(f'{name}_end')
        emit(prog, isa.addi(10, 10, 1))
        emit(prog, isa.nop())
        fixed.append((f'{name}_wait', target * line))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg(patched)
    rewrite = itcm_rewrite_arg((labels[label], 1, address, line) for label, address in rewrites)
    streams = '+itcm_fixed=' + ','.join(f'{labels[label]:x}:{WAIT - STREAM_LEAD}:{address:x}:'
                                        f'{FIXED_BEATS}:{FIXED_BURSTS}:2'
                                        for label, address in fixed)

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        streamed = [text for text in sim_lines(case_dir, 'tb control: ')
                    if ' FIXED writes at ' in text]
        if len(streamed) != len(fixed):
            problems.append(f'{len(streamed)} of {len(fixed)} FIXED write streams ran')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[old, rewrite, streams, f'+axi_latency={AXI_LATENCY}'])
