from dv.model import isa
from dv.tests.common import NMI_LINE, Case, const, emit, far_targets, fault_log_check, \
    fault_operands, finish, fixed_write_windows, irq_script, line_bytes, nmi_count_problems, \
    nmi_counter, pin_cycles, program, retrying_handler, return_target_problems, wait_loop, \
    wide_packet

LOG = 0x3000
LOADS = 0x500
FAR = 0x4000       # targets, past the lines that fetch holds after the re-arm
STREAM = 0x7000    # ITCM bytes that the DMA rewrites, away from the code
LIMIT = 16
OFFSETS = range(16)
BEATS = 16
BURSTS = 2         # byte beats take a merge cycle each, so this covers a return and its entry
WAIT = 100         # cycles after each return, so that its DMA run ends before the next B
MISALIGNED, COLLISION = 3, 2


def fault_packet(params, position):
    """A whole-line packet that misaligns its load (positions 1 and 2) or has a write
    collision while p3 is set (position 3, where a load would be illegal)."""
    packet = wide_packet(params, params['issue_w'])
    nop = 2 if params['issue_w'] == 8 else 1
    if position < 3:
        packet[nop + 1] = isa.ld(1, 12, 0)
    else:
        packet[nop] = isa.mvc_from(13, 'lc0')
        packet[0] = isa.addi(13, 13, 1, g=('p', 3))
    return packet


def build(params):
    prog = program(params)
    ops = params['issue_w']
    line = line_bytes(params)
    vbytes = params['vlen'] // 8

    nmi_counter(prog)

    # The first two delay packets of RETE load from the DTCM, so that their
    # own waits join those of fetch.
    retrying_handler(prog, params, rete_delay=[[isa.ld(24, 22, 0)], [isa.ld(25, 23, 0)]])
    const(prog, 22, LOADS)
    const(prog, 23, LOADS + 4)
    const(prog, 20, 0x5000)
    const(prog, 21, 0x5000 + vbytes)
    emit(prog, isa.vbcst(14, 0, 'i32'))
    emit(prog, isa.sync(1 << 14))
    emit(prog, isa.movk(18, LOG))

    # A delay packet of a B faults, so that RETE re-arms it with 3, 2 or 1
    # packets owed. The faulting packet and the owed ones after it fill whole
    # lines from op 1, so the owed packets span up to four lines, which fetch
    # reads after the RETE commits, and the target lies far away.
    cases = []
    expected = []
    for position, cause in ((1, MISALIGNED), (2, MISALIGNED), (3, COLLISION)):
        for offset in OFFSETS:
            name = f'delay{position}_{offset}'
            fault_operands(prog)
            while (prog.addr + 4 * position) % line != 4:
                emit(prog, isa.nop())
            prog.label(f'{name}_branch')
            emit(prog, isa.b(f'{name}_target'))
            for slot in (1, 2, 3):
                if slot == position:
                    prog.label(f'{name}_fault')
                    emit(prog, *fault_packet(params, position))
                elif slot > position:
                    emit(prog, *wide_packet(params, ops))
                else:
                    emit(prog, isa.addi(10 + slot, 10 + slot, 1))
            emit(prog, isa.addi(14, 14, 1))  # skipped
            prog.label(f'{name}_back')
            wait_loop(prog, WAIT)
            cases.append((name, offset))
            expected.append((name, cause, 4 - position))
    finish(prog)

    far_targets(prog, FAR, [name for name, _ in cases])

    # The NMI rises offset cycles after the commit of the packet two ahead of
    # the RETE, and the DMA writes single bytes of the ITCM from the B on, so
    # that every fetch of the return meets a merge cycle or a DMA turn.
    labels = prog.labels
    clear = labels['exception_return'] - 8
    script = irq_script(*[(clear, count, NMI_LINE, offset, offset, 0, 0)
                          for count, (_, offset) in enumerate(cases, 1)])
    fixed = '+itcm_fixed=' + ','.join(
        f'{labels[f"{name}_branch"]:x}:1:{STREAM:x}:{BEATS}:{BURSTS}:0' for name, _ in cases)
    targets = {labels[f'{name}_target'] for name, _ in cases}

    def sim_check(case_dir, result, params):
        problems = nmi_count_problems(case_dir, len(cases))
        windows = fixed_write_windows(case_dir)
        if len(windows) != len(cases):
            problems.append(f'{len(windows)} runs of FIXED ITCM writes for {len(cases)} returns')
        outside = [pin for _, pin in pin_cycles(case_dir)
                   if not any(low <= pin <= high for low, high, _ in windows)]
        if outside:
            problems.append(f'NMIs raised outside the FIXED ITCM writes at cycles {outside}')
        return problems + return_target_problems(case_dir, targets)

    return Case(prog, interrupts=True, check=fault_log_check(prog, LOG, expected),
                sim_check=sim_check,
                plusargs=[script, fixed, '+ack_check', f'+latency_lines={1 << NMI_LINE:x}',
                          f'+latency_max={LIMIT}', '+irq_wait_max=3000'])
