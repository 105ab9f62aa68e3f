from dv.model import isa
from dv.tests.common import Case, backedge_counts, const, emit, finish, flow_problems, \
    irq_script, line_bytes, log_events, nops, program, trace, wrapped_branch, zero_backedge_arg

COUNT = 30
BODY = 17
START = 0x30        # bytes below the top, so p12 sits at address 0
ISTP = 0x400
TAKE_AFTER = 3      # packets from the commit that raises the line to the packet it interrupts
# body packet that the interrupt returns to, and the pass it is taken in
RETURNS = [(0, 5), (5, 11), (14, 17), (0, 23)]


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    labels = prog.labels
    start = top - START
    body = [(start + 4 * k) % top for k in range(BODY + 6)]

    # HANDLER
    here = prog.addr
    prog.at(ISTP + line_bytes(params))
    emit(prog, wrapped_branch(ISTP + line_bytes(params), 0x800, top))
    nops(prog, 3)
    prog.at(0x800)
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)

    # BODY ACROSS THE TOP
    prog.at(start - 12)
    emit(prog, isa.loopi(0, 3, BODY - 1, COUNT))
    nops(prog, 2)
    for k in range(BODY + 2):
        prog.at(body[k])
        emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
    prog.at(body[BODY + 2])
    emit(prog, isa.br(17))
    for k in range(BODY + 3, BODY + 6):
        prog.at(body[k])
        emit(prog, isa.nop())
    prog.at(here)

    emit(prog, isa.movk(1, 1))
    const(prog, 3, ISTP)
    emit(prog, isa.mvc_to('istp', 3))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))
    const(prog, 16, start - 12)
    emit(prog, isa.Ref(lambda address, labels: isa.movk(17, labels['back']), 'movk back'))
    emit(prog, isa.br(16))
    nops(prog, 3)
    prog.label('back')
    emit(prog, isa.mvc_from(10, 'lc0'))
    finish(prog)

    # The line rises at a commit TAKE_AFTER packets before the one it must
    # interrupt, counted back across the back-edge when needed.
    raises = []
    for packet, number in RETURNS:
        before = packet - TAKE_AFTER
        if before < 0:
            before, number = before + BODY, number - 1
        raises.append((body[before], number, 0, 0, 0, 0, 0))
    backedge = (body[BODY - 1], body[0])
    exit_pair = (body[BODY - 1], body[BODY])
    region = {address: k for k, address in enumerate(body)}

    def sim_check(case_dir, result, params):
        problems = []
        returned = [pc for _, _, pc in log_events(case_dir, 'I')]
        wanted = [body[packet] for packet, _ in RETURNS]
        if returned != wanted:
            problems.append(f'returns to {[f"{pc:08x}" for pc in returned]}, expected '
                            f'{[f"{pc:08x}" for pc in wanted]}')
        events = trace(case_dir)
        found = flow_problems(events, region, [backedge])
        if found:
            problems.append(f'{len(found)} slow steps, the first {found[0]}')
        counts = backedge_counts(events, [backedge, exit_pair])
        interrupted = sum(1 for packet, _ in RETURNS if packet == 0)
        if counts[backedge] != COUNT - 1 - interrupted:
            problems.append(f'{counts[backedge]} back-edges without an interrupt, expected '
                            f'{COUNT - 1 - interrupted}')
        if counts[exit_pair] != 1:
            problems.append(f'loop exit seen {counts[exit_pair]} times')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[zero_backedge_arg([backedge]), irq_script(*raises), '+ack_check',
                          '+irq_wait_max=3000', '+commit_trace'])
