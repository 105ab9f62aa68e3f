from dv.model import isa
from dv.tests.common import Case, backedge_counts, const, emit, finish, flow_problems, \
    irq_script, itcm_old_arg, line_bytes, log_events, nops, place_versions, program, \
    rewrite_count_problems, sim_lines, trace, wait_loop, wrapped_branch, zero_backedge_arg

COUNT = 30
BODY = 17
START = 0x30        # bytes below the top, so p12 sits at address 0
ISTP = 0x400
TAKE_AFTER = 3      # packets from the commit that raises the line to the packet it interrupts
# body packet that the interrupt returns to, and the pass it is taken in
RETURNS = [(0, 5), (5, 11), (14, 17), (0, 23)]
LINEAR = 12         # body packets of the loop whose body starts at address 0
LINEAR_SETUP = 0x10  # bytes below the top of its setup
LINEAR_RETURN = 0x08  # bytes below the top of the packet the interrupt returns to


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
    # A second loop, set up below the top with its linear body from address 0,
    # is entered 2 packets before its setup and interrupted before the packet
    # 0x08 below the top, ahead of its body. Its words overlap the first loop,
    # so the first runs from loaded words and the DMA writes the second during
    # a halt.
    across = {(start - 12) % top: isa.loopi(0, 3, BODY - 1, COUNT),
              (start - 8) % top: isa.nop(), (start - 4) % top: isa.nop()}
    for k in range(BODY + 2):
        across[body[k]] = isa.addi(5 + k % 4, 5 + k % 4, 1)
    across[body[BODY + 2]] = isa.br(17)
    for k in range(BODY + 3, BODY + 6):
        across[body[k]] = isa.nop()
    setup = top - LINEAR_SETUP
    entry = setup - 8
    linear = {entry: isa.nop(), entry + 4: isa.nop(),
              setup: isa.loopi(0, 4, LINEAR - 1, COUNT)}
    for address in range(setup + 4, top, 4):
        linear[address] = isa.nop()
    for k in range(LINEAR + 1):
        linear[4 * k] = isa.addi(5 + k % 4, 5 + k % 4, 1)
    linear[4 * (LINEAR + 1)] = isa.br(17)
    for k in range(LINEAR + 2, LINEAR + 5):
        linear[4 * k] = isa.nop()
    loaded, patches = place_versions(prog, top, across, linear)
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

    # the model takes new words up to 64 packets ahead of their write
    wait_loop(prog, 100)
    for index in range(len(patches)):
        prog.label(f'patch_{index}')
        nops(prog, 8)
    const(prog, 16, entry)
    emit(prog, isa.Ref(lambda address, labels: isa.movk(17, labels['linear_back']),
                       'movk linear_back'))
    emit(prog, isa.br(16))
    nops(prog, 3)
    prog.label('linear_back')
    emit(prog, isa.mvc_from(10, 'lc0'))
    finish(prog)

    # The line rises at a commit TAKE_AFTER packets before the one it must
    # interrupt, counted back across the back-edge when needed. The packet
    # before the second setup is body packet 7 of the first loop, which
    # commits once in each of its passes.
    raises = []
    for packet, number in RETURNS:
        before = packet - TAKE_AFTER
        if before < 0:
            before, number = before + BODY, number - 1
        raises.append((body[before], number, 0, 0, 0, 0, 0))
    linear_return = top - LINEAR_RETURN
    trigger = linear_return - 4 * TAKE_AFTER
    raises.append((trigger, COUNT + 1 if trigger in body else 1, 0, 0, 0, 0, 0))
    backedge = (body[BODY - 1], body[0])
    exit_pair = (body[BODY - 1], body[BODY])
    region = {address: k for k, address in enumerate(body)}
    linear_edge = (4 * (LINEAR - 1), 0)
    linear_exit = (4 * (LINEAR - 1), 4 * LINEAR)
    linear_region = {(entry + 4 * k) % top: k
                     for k in range((top - entry) // 4 + LINEAR + 2)}
    halt = '+halt_at=' + ','.join(f'{labels[f"patch_{index}"]:x}:1:0:{address:x}:{size:x}'
                                  for index, (address, size) in enumerate(patches))

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(patches))
        returned = [pc for _, _, pc in log_events(case_dir, 'I')]
        wanted = [body[packet] for packet, _ in RETURNS] + [linear_return]
        if returned != wanted:
            problems.append(f'returns to {[f"{pc:08x}" for pc in returned]}, expected '
                            f'{[f"{pc:08x}" for pc in wanted]}')
        halted = [int(text.split()[-1]) for text in sim_lines(case_dir, 'tb control: halted at')]
        if not halted:
            return problems + ['no halt before the second loop']
        events = trace(case_dir)
        for name, part, part_region, edge, exit_edge, interrupted in (
                ('first loop', [e for e in events if e[0] < halted[0]], region, backedge,
                 exit_pair, sum(1 for packet, _ in RETURNS if packet == 0)),
                ('linear loop', [e for e in events if e[0] > halted[-1]], linear_region,
                 linear_edge, linear_exit, 0)):
            found = flow_problems(part, part_region, [edge])
            if found:
                problems.append(f'{name}: {len(found)} slow steps, the first {found[0]}')
            counts = backedge_counts(part, [edge, exit_edge])
            if counts[edge] != COUNT - 1 - interrupted:
                problems.append(f'{name}: {counts[edge]} back-edges without an interrupt, '
                                f'expected {COUNT - 1 - interrupted}')
            if counts[exit_edge] != 1:
                problems.append(f'{name}: loop exit seen {counts[exit_edge]} times')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[itcm_old_arg(loaded), halt, zero_backedge_arg([backedge, linear_edge]),
                          irq_script(*raises), '+ack_check', '+irq_wait_max=3000',
                          '+commit_trace'])
