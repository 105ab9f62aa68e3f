from dataclasses import dataclass, field
from typing import Callable, Optional

from dv.model import isa
from dv.model.isa import packet

BOOT = 0x1000  # above the vector table of every build
EXC_ENTRY = 17
SCRATCH_V = 15  # vector register that only the filler packets write


@dataclass
class Case:
    program: isa.Program
    stop: str = 'stop'
    boot: int = BOOT
    plusargs: list = field(default_factory=list)
    max_cycles: int = 200000
    interrupts: bool = False  # replay the interrupt entries of the testbench's log
    kernel: Optional[tuple] = None  # labels of the MAC-busy window
    mac_busy_min: Optional[float] = None  # target in percent over that window
    traffic: Optional[tuple] = None  # (base, bytes) of background DMA traffic
    axi_error: Optional[tuple] = None  # (base, bytes, resp) on the master port
    check: Optional[Callable] = None  # check(dtcm, params) -> list of messages
    sim_check: Optional[Callable] = None  # sim_check(case_dir, result, params) -> list of messages
    end: str = 'stop'  # how the model run must end ('double fault' for a planned one)
    flags: list = field(default_factory=list)  # text of every rule violation the model must flag
    random_init: bool = False  # start the core from a random two-state value, seeded by the run


def program(params):
    prog = isa.Program(params['issue_w'], params['itcm_bytes'], params['dtcm_bytes'])
    prog.at(BOOT)
    return prog


def line_bytes(params):
    return 4 * params['issue_w']


def emit(prog, *ops):
    """One packet of the given ops."""
    return prog.emit(packet(list(ops)))


def nops(prog, count):
    for _ in range(count):
        emit(prog, isa.nop())


def const(prog, rd, value):
    """rd = value in one or two packets."""
    value &= 0xFFFFFFFF
    signed = value - (1 << 32) if value & 0x80000000 else value
    emit(prog, isa.movk(rd, value & 0xFFFF))
    if not -0x8000 <= signed < 0x8000:
        emit(prog, isa.mvkh(rd, value >> 16))


def vector_fill(prog, count):
    """Vector packets that only write the scratch register, to let vector latencies pass."""
    for _ in range(count):
        emit(prog, isa.vbcst(SCRATCH_V, 0, 'i32'))


def finish(prog):
    """The stop packet, then a branch to itself that runs until the halt."""
    prog.label('stop')
    emit(prog, isa.nop())
    prog.label('spin')
    emit(prog, isa.b('spin'))
    nops(prog, 3)


def vector_entry(prog, params, entry, target):
    """A vector table entry at ISTP 0 that branches to target; it fills one fetch line."""
    here = prog.addr
    prog.at(entry * line_bytes(params))
    emit(prog, isa.b(target))
    nops(prog, 3)
    prog.at(here)


def skipping_handler(prog, params, resume_reg=29):
    """Exception handler that records ECAUSE, EADDR and EBD and returns to the address in resume_reg."""
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    emit(prog, isa.mvc_from(26, 'ecause'))
    emit(prog, isa.mvc_from(27, 'eaddr'))
    emit(prog, isa.mvc_from(28, 'ebd'))
    emit(prog, isa.mvc_to('epc', resume_reg))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)


EXCEPTION_LOG = ('ecause', 'ebd', 'ebt', 'epc')  # the registers that retrying_code logs


def log_registers(prog, registers, log_reg):
    """Stores the named control registers through log_reg with post-increment, by r26."""
    for register in registers:
        emit(prog, isa.mvc_from(26, register))
        emit(prog, isa.st(26, log_reg, 1, pi=True))


def logging_handler(prog, params, registers, log_reg=18, resume_reg=29):
    """Exception handler that logs the named control registers through log_reg and returns to
    the address in resume_reg."""
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    log_registers(prog, registers, log_reg)
    emit(prog, isa.mvc_to('epc', resume_reg))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(here)


def retrying_handler(prog, params, log_reg=18, rete_delay=()):
    """Exception handler that logs ECAUSE, EBD, EBT and EPC through log_reg, clears the cause
    (aligns r12 and clears p3) and returns to the faulting packet with RETE at label
    exception_return. rete_delay gives the ops of its first delay packets, NOPs the rest."""
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    retrying_code(prog, 'exception', log_reg, rete_delay=rete_delay)
    prog.at(here)


def retrying_code(prog, name, log_reg=18, rete_ops=(), rete_delay=(), pad=0):
    """The code of retrying_handler at the current address, with labels name_handler,
    name_clear (the first packet after the log) and name_return (the RETE). rete_ops join
    the RETE packet, and pad NOP packets go between the clearing packets and the RETE."""
    prog.label(f'{name}_handler')
    log_registers(prog, EXCEPTION_LOG, log_reg)
    prog.label(f'{name}_clear')
    emit(prog, isa.andi(12, 12, -4))
    emit(prog, isa.cmpi(3, 0, 0, 'ne'))
    nops(prog, pad)
    prog.label(f'{name}_return')
    emit(prog, isa.rete(), *rete_ops)
    for ops in rete_delay:
        emit(prog, *ops)
    nops(prog, 3 - len(rete_delay))


def fault_operands(prog):
    """r12 = 0x502, which misaligns a word load, and p3 = 1; retrying_handler clears both."""
    emit(prog, isa.movk(12, 0x502))
    emit(prog, isa.cmpi(3, 0, 0, 'eq'))


def collision_at(prog, line, offset, label):
    """fault_operands, then at op offset offset of a line, after four ADDIs and padding NOPs,
    a two-op packet at label that raises a write collision while p3 is set."""
    fault_operands(prog)
    for _ in range(4):
        emit(prog, isa.addi(5, 5, 1))
    while prog.addr % line != 4 * offset:
        emit(prog, isa.nop())
    prog.label(label)
    emit(prog, isa.mvc_from(13, 'lc0'), isa.addi(13, 13, 1, g=('p', 3)))


def delay_fault(prog, name, branch, slot, fault):
    """A branch packet whose delay packet number slot (1 to 3) is fault, then a packet that the
    branch skips and the target. Labels name_fault and name_target."""
    emit(prog, *branch)
    for position in (1, 2, 3):
        if position == slot:
            prog.label(f'{name}_fault')
            emit(prog, *fault)
        else:
            emit(prog, isa.addi(10 + position, 10 + position, 1))
    emit(prog, isa.addi(14, 14, 1))  # skipped
    prog.label(f'{name}_target')
    emit(prog, isa.addi(15, 15, 1))
    nops(prog, 2)


def fault_log_check(prog, log, expected):
    """Check of the words that retrying_handler logs at log, for (name, cause, owed) cases."""
    def check(dtcm, params):
        words = []
        for name, cause, owed in expected:
            words += [cause, owed, prog.labels[f'{name}_target'], prog.labels[f'{name}_fault']]
        return expect_words(dtcm, log, words, 'ECAUSE, EBD, EBT and EPC')
    return check


def far_targets(prog, address, names, pad=3):
    """At address, the target of each named re-armed B, which branches back to name_back."""
    prog.at(address)
    for name in names:
        prog.label(f'{name}_target')
        emit(prog, isa.addi(15, 15, 1))
        emit(prog, isa.b(f'{name}_back'))
        nops(prog, pad)


def nmi_count_problems(case_dir, expected):
    """Whether the testbench raised and measured expected NMI entries."""
    raised = len(pin_cycles(case_dir))
    measured = len(sim_lines(case_dir, 'IRQ latency:'))
    if raised != expected or measured != raised:
        return [f'{raised} NMIs raised and {measured} entries measured, '
                f'expected {expected} of each']
    return []


def return_target_problems(case_dir, targets, what='a re-armed target'):
    """Whether an interrupt returned to one of targets."""
    returns = {pc for _, _, pc in log_events(case_dir, 'I')}
    if not targets & returns:
        return [f'no NMI was taken at {what}']
    return []


def rearm_nmi_check(expected, targets, what='a re-armed target'):
    """sim_check of expected NMI entries, one of which returns to a target."""
    def sim_check(case_dir, result, params):
        return (nmi_count_problems(case_dir, expected)
                + return_target_problems(case_dir, targets, what))
    return sim_check


def counting_handler(prog, params, irq=1):
    """Handler of irq at 0x800 that counts its entries in r20 and returns."""
    vector_entry(prog, params, irq, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)


def waiting_irq_handler(prog, params, wait=0, irq=1):
    """Handler of irq at 0x800 that counts its entries in r30, waits wait NOP packets and
    returns."""
    vector_entry(prog, params, irq, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(30, 30, 1))
    nops(prog, wait)
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)


def enable_interrupts(prog, register):
    """Set IER and CSR to 1 through register."""
    emit(prog, isa.movk(register, 1))
    emit(prog, isa.mvc_to('ier', register))
    emit(prog, isa.mvc_to('csr', register))


def nmi_counter(prog):
    """NMI handler in vector entry 0 that counts its entries in r21 and returns, so that its
    first packet commits in its first cycle in EX1."""
    here = prog.addr
    prog.at(0)
    emit(prog, isa.addi(21, 21, 1))
    emit(prog, isa.retn())
    nops(prog, 3)
    prog.at(here)


def irq_counter(prog, params, irq=0):
    """Handler of irq in its own vector entry that counts its entries in r20 and returns. On
    four-slot lines it runs on into the next entry. Its first packet is a NOP, so that the
    entry of irq 0 can share that word with the last delay packet of nmi_counter."""
    here = prog.addr
    entry = (irq + 1) * line_bytes(params)
    if prog.ops.get(entry) != packet([isa.nop()])[0]:
        emit(prog.at(entry), isa.nop())
    prog.at(entry + 4)
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)


def bank_layout(params):
    """Bytes per bank word, and the distance between two rows of one bank."""
    width = params['dtcm_bank_w'] // 8
    return width, width * params['dtcm_banks']


def strided_size(params):
    """Element size code whose one-bank strided load takes 16 or 32 cycles."""
    return 0 if params['vlen'] == 128 else 2


def label_address(prog, register, label, bias=0):
    """register = the ITCM address of label plus bias. MOVK sign-extends, so MVKH clears the
    upper half of addresses at 0x8000 and above."""
    emit(prog, isa.Ref(lambda address, labels: isa.movk(register, labels[label] + bias),
                       f'movk {label}'))
    emit(prog, isa.mvkh(register, 0))


def expect_fault(prog, packet_ops, label, resume_reg=29):
    """Points resume_reg past a packet that must raise an exception, then emits it."""
    const_resume = isa.Ref(lambda address, labels: isa.movk(resume_reg, labels[label]),
                           f'movk {label}')
    prog.emit(packet([const_resume]))
    emit(prog, *packet_ops)
    prog.label(label)


def wide_packet(params, size):
    """A packet of size ops that needs no unit twice and may sit in any delay packet.

    It reads v14, r20 and r21, and VEXT takes the SLS slot."""
    packet = [isa.addi(3, 3, 1), isa.nop(), isa.vext(24, 14, 3, 2),
              isa.vbcst(SCRATCH_V, 3, 'i32')]
    if params['issue_w'] == 8:
        packet[1:1] = [isa.addi(4, 4, 1)]
        packet += [isa.vmacs(7, 14, 3, ow=True), isa.vld(12, 20, 0), isa.vld(13, 21, 0)]
    return packet[:size]


def align(prog):
    """NOP packets up to the next fetch-line boundary, for code that falls through to it."""
    while prog.addr % (4 * prog.issue_w):
        emit(prog, isa.nop())


def padded_loop(prog, params, loop, name, count_reg, pad, packets):
    """LOOP setup at word pad of its fetch line, its two delay packets, then
    one body packet labelled name_k for each op list of packets."""
    while prog.addr % line_bytes(params) != 4 * pad:
        emit(prog, isa.nop())
    emit(prog, isa.loop(loop, f'{name}_0', f'{name}_{len(packets) - 1}', count_reg))
    nops(prog, 2)
    for k, ops in enumerate(packets):
        prog.label(f'{name}_{k}')
        emit(prog, *ops)


def words(values, width):
    """Little-endian bytes of integers of width bytes."""
    return b''.join((int(v) & ((1 << (8 * width)) - 1)).to_bytes(width, 'little') for v in values)


def pattern(count, seed):
    """Deterministic bytes with every bit pattern class, for vector operands."""
    state = seed * 2654435761 & 0xFFFFFFFF
    values = bytearray()
    specials = [0x00, 0x7F, 0x80, 0xFF, 0x01, 0xFE]
    for index in range(count):
        state = (state * 1103515245 + 12345) & 0xFFFFFFFF
        values.append(specials[index % 6] if index % 5 == 0 else (state >> 16) & 0xFF)
    return bytes(values)


def load_vectors(prog, params, base_reg, base, registers, seed=1):
    """Places one pattern vector per register at base and loads them, leaving their latency passed."""
    vbytes = params['vlen'] // 8
    for k, reg in enumerate(registers):
        prog.data(base + k * vbytes, pattern(vbytes, seed + k))
    const(prog, base_reg, base)
    for reg in registers:
        emit(prog, isa.vld(reg, base_reg, vbytes // 4, e=2, pi=True))
    vector_fill(prog, 3)


# INTERRUPTS AND CONTROL
NMI_LINE = 16  # line number of the NMI in the testbench's scripts and in the log


def irq_script(*raises):
    """+irq_script from (pc, count, line, delay_min, delay_max, hold, release_pc) tuples.

    count 0 raises on every commit of pc. hold 0 keeps the line high until its
    acknowledge, or until release_pc commits when that is not 0.
    """
    return '+irq_script=' + ','.join(
        f'{pc:x}:{count}:{line}:{low}:{high}:{hold}:{release:x}'
        for pc, count, line, low, high, hold, release in raises)


def address_list(name, *pairs):
    """A plusarg of address pairs such as +zero_backedge=end:start,..."""
    return f'+{name}=' + ','.join(':'.join(f'{value:x}' for value in pair) for pair in pairs)


def packet_ops(prog, params):
    """(address, decoded ops) of every packet of the image."""
    from dv.model.decode import decode
    image = prog.image(params['itcm_bytes'])
    for start in prog.packets:
        ops, address = [], start
        while len(ops) < params['issue_w']:
            word = int.from_bytes(image[address:address + 4], 'little')
            ops.append(decode(word, address))
            if not word >> 31:
                break
            address += 4
        yield start, ops


def loop_pairs(prog, params, steady=False):
    """(end, start) of every loop that a setup in the image arms.

    With steady, only the loops whose end and start packets hold no memory,
    vector, SYNC or branch op, which could hold EX1 at the back-edge."""
    packets = dict(packet_ops(prog, params))
    pairs = set()
    for address, ops in packets.items():
        for op in ops:
            if op.name in ('loop', 'loopi'):
                start = address + 4 * op.f['start']
                pairs.add((start + 4 * op.f['len'], start))
    if steady:
        def quiet(address):
            return all(op.unit in ('salu', 'ctl') and op.name not in ('b', 'br', 'sync')
                       for op in packets.get(address, []))
        pairs = {(end, start) for end, start in pairs if quiet(end) and quiet(start)}
    return sorted(pairs)


def zero_backedge_arg(pairs):
    """+zero_backedge for (end, start) address pairs."""
    return address_list('zero_backedge', *pairs)


def model_exception_problems(case_dir, result):
    """A problem unless the testbench's log raised exactly the model's exceptions."""
    expected = [(int(fields[2]), int(fields[3], 16)) for fields in map(str.split, result.log)
                if fields[1] == 'X']
    raised = [(cause, pc) for _, cause, pc in log_events(case_dir, 'X')]
    if raised != expected:
        return [f'exceptions {[(c, hex(p)) for c, p in raised]}, model '
                f'{[(c, hex(p)) for c, p in expected]}']
    return []


def wait_loop(prog, count):
    """About count cycles of one-packet LOOP0 passes, which leave LC0 at 0."""
    emit(prog, isa.loopi(0, 3, 0, min(count, 127)))
    nops(prog, 2)
    emit(prog, isa.nop())


def log_events(case_dir, kind):
    """(packet, value, pc) of the I or X lines of the testbench's write log."""
    events = []
    path = case_dir / 'rtl.log'
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 4 and fields[1] == kind:
                events.append((int(fields[0]), int(fields[2]), int(fields[3], 16)))
    return events


def sim_lines(case_dir, prefix):
    path = case_dir / 'sim.log'
    text = path.read_text() if path.is_file() else ''
    return [line for line in text.splitlines() if line.startswith(prefix)]


def fixed_write_windows(case_dir, memory='ITCM'):
    """(first cycle, last cycle, beats) of every run of FIXED writes to memory (ITCM or
    DTCM), in order."""
    windows = []
    for line in sim_lines(case_dir, f'tb control: {memory} FIXED writes'):
        fields = line.split()
        windows.append((int(fields[9]), int(fields[11].rstrip(',')), int(fields[12])))
    return windows


def spare_in_bank(spare, line, address):
    """Of the two lines at spare, the one in the ITCM bank of address (lines alternate banks)."""
    return spare + line * ((address // line - spare // line) % 2)


def reserve_spare(prog, params, spare):
    """NOPs over the two lines at spare, which the DMA rewrites and no code runs."""
    here = prog.addr
    prog.at(spare)
    nops(prog, 2 * params['issue_w'])
    prog.at(here)


def fixed_stream(start, address, beats, bursts):
    """One +itcm_fixed stream of word beats to address, started by the commit at start."""
    return f'{start:x}:1:{address:x}:{beats}:{bursts}:2'


def placed_loop_setup(prog, name, loop, end, count, moves, pad):
    """MOVK of every (register, label, text) in moves, then the LOOPI setup of loop from
    name_0 to end, placed pad words into its line, with its label name_setup."""
    for register, label, what in moves:
        emit(prog, isa.Ref(lambda address, labels, register=register, label=label:
                           isa.movk(register, labels[label]), what))
    align(prog)
    nops(prog, pad)
    prog.label(f'{name}_setup')
    emit(prog, isa.loopi(loop, f'{name}_0', end, count))
    nops(prog, 2)


def moved_rest_case(prog, params, runs, count, spare, beats, burst_cycles):
    """Case of loops that move LS0 while the DMA writes the spare line in the bank of
    their first rest packet. runs holds (name, rest packet, last packet)."""
    labels = prog.labels
    line = line_bytes(params)
    reserve_spare(prog, params, spare)

    # the spare line of the same bank, counting lines L and L+1 as the two banks
    fixed = []
    for name, rest, last in runs:
        address = spare_in_bank(spare, line, labels[f'{name}_{rest}'])
        bursts = count * (last + 1) // burst_cycles + 1
        fixed.append(fixed_stream(labels[f'{name}_setup'], address, beats, bursts))
    checks = []
    pairs = []
    for name, _, last in runs:
        region = {labels[f'{name}_setup']: -3, labels[f'{name}_exit']: last + 1}
        region.update({labels[f'{name}_{k}']: k for k in range(last + 1)})
        edge = (labels[f'{name}_{last}'], labels[f'{name}_0'])
        pairs.append(edge)
        checks.append((name, region, edge))

    def sim_check(case_dir, result, params):
        problems = []
        windows = [(low, high) for low, high, _ in fixed_write_windows(case_dir)]
        if len(windows) != len(fixed):
            problems.append(f'{len(windows)} of {len(fixed)} FIXED streams ran')
        events = trace(case_dir)
        commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
        for name, region, edge in checks:
            taken = [cycle for (_, before), (cycle, pc) in zip(commits, commits[1:])
                     if (before, pc) == edge]
            if len(taken) != count - 1:
                problems.append(f'{name}: {len(taken)} back-edges, expected {count - 1}')
            if not any(low <= cycle <= high for cycle in taken for low, high in windows):
                problems.append(f'{name}: no back-edge while the DMA wrote')
            slow = flow_problems(events, region, [edge])
            if slow:
                problems.append(f'{name}: {len(slow)} slow steps, the first {slow[0]}')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=['+itcm_fixed=' + ','.join(fixed), zero_backedge_arg(pairs),
                          '+commit_trace'])


def model_run(prog, params, stop='stop', boot=BOOT, replay=()):
    """The program on the reference model, by default without interrupts."""
    from dv.model import sy_model
    model = sy_model.Model({key: params[key] for key in
                            ('issue_w', 'vlen', 'n_salu', 'itcm_bytes', 'dtcm_bytes')}, quiet=True)
    return model.run(prog.image(params['itcm_bytes']), prog.dtcm_image(params['dtcm_bytes']),
                     boot, prog.labels[stop], replay)


def read_words(dtcm, address, count, width=4):
    return [int.from_bytes(dtcm[address + width * k:address + width * (k + 1)], 'little')
            for k in range(count)]


def expect_words(dtcm, address, expected, what):
    found = read_words(dtcm, address, len(expected))
    if found != list(expected):
        return [f'{what}: {[hex(v) for v in found]}, expected {[hex(v) for v in expected]}']
    return []


# CYCLE TRACE
def itcm_old_arg(words):
    """+itcm_old for (address, word) pairs loaded in place of the image."""
    return '+itcm_old=' + ','.join(f'{address:x}:{word:x}' for address, word in words)


def itcm_rewrite_arg(rewrites):
    """+itcm_rewrite for (trigger pc, count, address, bytes) rewrites."""
    return '+itcm_rewrite=' + ','.join(f'{pc:x}:{count}:{address:x}:{size:x}'
                                       for pc, count, address, size in rewrites)


def rewrite_count_problems(case_dir, expected):
    """A problem unless exactly the expected number of ITCM rewrites ran."""
    windows = sim_lines(case_dir, 'tb control: ITCM rewrite')
    if len(windows) != expected:
        return [f'{len(windows)} of {expected} ITCM rewrites ran']
    return []


def armed_after_rewrite_problems(case_dir, labels, blocks):
    """Problems of a run whose blocks (trigger, patched, armed) must each arm
    their loop after the ITCM rewrite of that block has ended."""
    problems = rewrite_count_problems(case_dir, len(blocks))
    ends = [int(text.split()[-1]) for text in sim_lines(case_dir, 'tb control: ITCM rewrite')]
    commits = {}
    for cycle, kind, _, pc in trace(case_dir):
        if kind == 'commit':
            commits.setdefault(pc, cycle)
    for (_, _, armed), end in zip(blocks, ends):
        if commits.get(labels[armed], 0) <= end:
            problems.append(f'{armed} committed before the rewrite ended in cycle {end}')
    return problems


def trace(case_dir):
    """(cycle, kind, value, pc) of the commits, takes and exceptions that +commit_trace prints.

    kind is 'commit', 'take' (value is the line) or 'exception' (value is the cause).
    """
    events = []
    for line in sim_lines(case_dir, 'tb control: cycle '):
        fields = line.split()
        cycle, kind = int(fields[3]), fields[4]
        if kind == 'commit':
            events.append((cycle, kind, 0, int(fields[5], 16)))
        elif kind == 'take':
            events.append((cycle, kind, int(fields[5]), int(fields[7], 16)))
        elif kind == 'exception':
            events.append((cycle, kind, int(fields[5]), int(fields[7], 16)))
    return events


def first_causes(case_dir):
    """Cause of the first exception that +commit_trace shows at each pc."""
    raised = {}
    for line in sim_lines(case_dir, 'tb control: cycle '):
        fields = line.split()
        if fields[4] == 'exception':
            raised.setdefault(int(fields[7], 16), int(fields[5]))
    return raised


def axi_access_problems(case_dir):
    """A problem if the AXI log shows any read or write address."""
    path = case_dir / 'axi.log'
    lines = path.read_text().splitlines() if path.is_file() else []
    accesses = [line for line in lines if line.startswith(('AR ', 'AW '))]
    return [f'AXI access made: {accesses[0]}'] if accesses else []


def pin_cycles(case_dir):
    """(line, cycle) of every scripted raise, the cycle being the first one the pin is high in.

    The driver raises a line on a falling edge and prints the count of the
    rising edge before it, so the line is first sampled at the next one.
    """
    raised = []
    for line in sim_lines(case_dir, 'tb control: line '):
        fields = line.split()
        if fields[4] == 'raised':
            raised.append((int(fields[3]), int(fields[7]) + 1))
    return raised


def backedge_problems(events, pairs, untimed=()):
    """Back-edges among the (end, start) address pairs that took a cycle, and the pairs seen.

    A take or an exception between two commits is not a back-edge. The first
    back-edge of each pair in untimed is seen but not timed.
    """
    problems, seen = [], set()
    previous = None
    for cycle, kind, _, pc in events:
        if kind != 'commit':
            previous = None
            continue
        pair = (previous[1], pc) if previous else None
        if pair in pairs:
            timed = pair in seen or pair not in untimed
            seen.add(pair)
            if timed and cycle != previous[0] + 1:
                problems.append(f'back-edge {previous[1]:08x} to {pc:08x} took '
                                f'{cycle - previous[0] - 1} cycles at cycle {cycle}')
        previous = (cycle, pc)
    return problems, seen


def backedge_counts(events, pairs):
    """How often each (end, start) address pair was taken as a back-edge."""
    counts = dict.fromkeys(pairs, 0)
    previous = None
    for _, kind, _, pc in events:
        if kind != 'commit':
            previous = None
            continue
        if (previous, pc) in counts:
            counts[(previous, pc)] += 1
        previous = pc
    return counts



def body_gap_problems(events, name, body):
    """Bubbles between two packets of one loop body that commit one after the
    other, which a pass without stalls never has. body maps the address of each
    packet to its number."""
    gaps = []
    previous = None
    for cycle, kind, _, pc in events:
        if kind != 'commit':
            previous = None
            continue
        if previous and previous[1] in body and pc in body and cycle > previous[0] + 1:
            gaps.append((body[previous[1]], body[pc], cycle - previous[0] - 1, cycle))
        previous = (cycle, pc)
    if not gaps:
        return []
    first, later, length, cycle = gaps[0]
    return [f'{name}: {len(gaps)} bubbles inside the loop, the first of {length} cycles '
            f'from p{first} to p{later} at cycle {cycle}']


def steady_loop_check(pairs, bodies, least=1):
    """sim_check that the loops ran without a bubble and every back-edge of the
    (end, start) address pairs took no cycle, each pair at least least times.
    bodies holds (name, body) as for body_gap_problems. Needs +commit_trace."""
    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        problems = []
        for name, body in bodies:
            problems += body_gap_problems(events, name, body)
        problems += backedge_problems(events, set(pairs))[0]
        for (end, start), count in backedge_counts(events, pairs).items():
            if count < least:
                problems.append(f'back-edge {end:08x} to {start:08x} taken {count} times, '
                                f'expected {least} or more')
        return problems
    return sim_check


def pass_time_problems(name, stamps, expected):
    """A problem naming the first step between two CYCLO stamps that differs
    from expected, a list of (what, cycles) with one entry per step."""
    if len(stamps) != len(expected) + 1:
        return [f'{name}: {len(stamps)} stamps, expected {len(expected) + 1}']
    lengths = [later - earlier for earlier, later in zip(stamps, stamps[1:])]
    wrong = [(what, length, cycles) for (what, cycles), length in zip(expected, lengths)
             if length != cycles]
    if not wrong:
        return []
    what, length, cycles = wrong[0]
    seen = {}
    for length_seen in lengths:
        seen[length_seen] = seen.get(length_seen, 0) + 1
    figures = ', '.join(f'{cycles_seen} cycles {count} times'
                        for cycles_seen, count in seen.items())
    return [f'{name}: {what} took {length} cycles, expected {cycles}; {len(wrong)} of '
            f'{len(lengths)} steps wrong ({figures})']


def last_pass_problems(events, name, stamp_pc, exit_pc, cycles):
    """A problem unless the first commit at exit_pc after the last commit of
    stamp_pc comes cycles later, which times the last pass and the exit."""
    commits = [(cycle, pc) for cycle, kind, _, pc in events if kind == 'commit']
    last = max((index for index, (_, pc) in enumerate(commits) if pc == stamp_pc), default=None)
    if last is None:
        return [f'{name}: {stamp_pc:08x} never committed']
    exits = [cycle for cycle, pc in commits[last + 1:] if pc == exit_pc]
    if not exits:
        return [f'{name}: no exit to {exit_pc:08x} after the last pass']
    length = exits[0] - commits[last][0]
    if length != cycles:
        return [f'{name}: last pass and exit took {length} cycles, expected {cycles}']
    return []


def steady_case(prog, pairs, bodies, least):
    """Case that runs steady_loop_check on the (end, start) label pairs and on
    the (name, length) bodies whose packets are labelled name_0 on."""
    labels = prog.labels
    addresses = [(labels[end], labels[start]) for end, start in pairs]
    spans = [(name, {labels[f'{name}_{k}']: k for k in range(length)}) for name, length in bodies]
    return Case(prog, sim_check=steady_loop_check(addresses, spans, least),
                plusargs=[zero_backedge_arg(addresses), '+commit_trace'])


# CODE ACROSS THE TOP OF THE ITCM
def wrapped_branch(source, target, top, g=None):
    """B from source to target by the shorter way around the ITCM."""
    return isa.b(((target - source + top // 2) % top - top // 2) // 4, g=g)


def place_versions(prog, top, first, second):
    """Emits one-op packets of two programs given as {address: word}, the second
    in the image, and returns the +itcm_old words that load the first where the
    two differ and the (address, bytes) writes that put the second back."""
    for address in sorted(set(first) | set(second)):
        prog.at(address)
        emit(prog, second.get(address, first.get(address)))
    changed = sorted(address for address in first
                     if address in second and first[address] != second[address])
    patches = []
    # a write cannot wrap, so the two sides of the top get one each
    for high in (False, True):
        part = [address for address in changed if (address >= top // 2) == high]
        if part:
            patches.append((part[0], part[-1] + 4 - part[0]))
    return [(address, first[address]) for address in changed], patches


def flow_problems(events, region, pairs):
    """Bubbles between two commits in region that follow each other in address
    order or form one of the (end, start) back-edge pairs. The landing of a
    taken branch is not timed."""
    top_pairs = set(pairs)
    problems = []
    previous = None
    for cycle, kind, _, pc in events:
        if kind != 'commit':
            previous = None
            continue
        if previous and previous[1] in region and pc in region and cycle > previous[0] + 1:
            sequential = region[pc] == region[previous[1]] + 1
            if sequential or (previous[1], pc) in top_pairs:
                problems.append(f'{previous[1]:08x} to {pc:08x} took '
                                f'{cycle - previous[0] - 1} cycles at cycle {cycle}')
        previous = (cycle, pc)
    return problems


# WORDS BY PASS
def words_by_pass(lines, start, watched):
    """The op words that each packet of watched ({address: name}) ran in each
    pass of a write log, a pass beginning at every commit of start."""
    passes = []
    address = None
    for line in lines:
        fields = line.split()
        if len(fields) < 3:
            continue
        if fields[1] == '@':
            address = int(fields[2], 16)
            if address == start:
                passes.append({})
        elif fields[1] == 'O' and passes and address in watched:
            passes[-1].setdefault(watched[address], []).append(
                tuple(int(word, 16) for word in fields[2:]))
    return passes


def pass_letters(lines, start, watched, letters):
    """For each name of watched, one string per pass with a letter for every run
    of that packet (letters maps op words to a letter, others show as *, and a
    pass that did not run it as -)."""
    passes = words_by_pass(lines, start, watched)
    return {name: [''.join(letters.get(words, '*') for words in runs.get(name, ())) or '-'
                   for runs in passes]
            for name in dict.fromkeys(watched.values())}


def pass_words_problems(case_dir, result, start, watched, letters, expected=None, what=''):
    """Problems of the words that the watched packets ran in each pass, the
    simulation against the model and, for the names in expected, the model
    against the instruction set's letters (? stands for any run)."""
    path = case_dir / 'rtl.log'
    rtl = pass_letters(path.read_text().splitlines() if path.is_file() else [], start, watched,
                       letters)
    model = pass_letters(result.log, start, watched, letters)
    problems = []
    for name, runs in model.items():
        shown = f'rtl {" ".join(rtl[name])}, model {" ".join(runs)}'
        if rtl[name] != runs:
            first = next(number for number in range(max(len(runs), len(rtl[name])))
                         if number >= min(len(runs), len(rtl[name]))
                         or runs[number] != rtl[name][number])
            problems.append(f'{what}{name} first differs in pass {first + 1}, by pass {shown}')
        if expected and name in expected:
            wanted = expected[name]
            wrong = len(wanted) != len(runs) or any(
                len(want) != len(got) or any(w not in ('?', g) for w, g in zip(want, got))
                for want, got in zip(wanted, runs))
            if wrong:
                problems.append(f'{what}{name} by pass, instruction set {" ".join(wanted)}, '
                                f'{shown}')
    return problems
