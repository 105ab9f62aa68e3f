from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, const, emit, finish, irq_script, line_bytes, nops, \
    pin_cycles, program, sim_lines, trace, vector_entry

IRQ_LINE = 0
BANK = 5
LOAD_BASE = 0x4000
STREAM_BASE = 0x6000
SECOND_TABLE = 0x400
LIMIT = 16  # pin to the handler's first packet in EX1 (interface, Interrupts)
DELAYS = {False: (0, 2), True: range(6)}  # raise delays, from two packets ahead of the branch
LEAD = 8          # packets from the start of the DMA writes to the raising packet
BURSTS = 2        # of 16 byte beats, which outlast the branch shadow
TARGET_RUN = 90   # plain packets after each target, so that the blocks stay apart


def build(params):
    prog = program(params)
    line = line_bytes(params)
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    first_entry = (IRQ_LINE + 1) * line
    second_entry = SECOND_TABLE + first_entry

    # The handler of the second table puts ISTP back to the first. Where a move
    # to ISTP in a delay packet is an illegal packet, the exception handler
    # resumes after the faulting packet, at the address in r29.
    vector_entry(prog, params, EXC_ENTRY, 'exception_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('exception_handler')
    emit(prog, isa.mvc_to('epc', 29))
    emit(prog, isa.rete())
    nops(prog, 3)
    prog.at(first_entry)
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(second_entry)
    emit(prog, isa.addi(21, 21, 1))
    emit(prog, isa.mvc_to('istp', 30))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    const(prog, 12, LOAD_BASE + BANK * width)
    const(prog, 15, LOAD_BASE + BANK * width + row)
    emit(prog, isa.movk(30, 0))
    emit(prog, isa.movk(31, SECOND_TABLE))
    emit(prog, isa.movk(1, 1 << IRQ_LINE))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('csr', 2))

    # A taken B whose delay packets store bytes into bank 5, with the move to
    # ISTP in delay packet 1, 2 or 3. The DMA writes bytes into the same bank
    # one beat a cycle from a few packets ahead. Each byte store, from the
    # packet before the branch on, leaves a merge cycle, after which the DMA
    # takes its turn with a merge cycle of its own, so the next store waits 3
    # cycles. The line rises about as the branch commits, so that the request
    # is prioritized in the shadow.
    blocks = []
    for slot in (1, 2, 3):
        for waits in (False, True):
            for delay in DELAYS[waits]:
                name = f'branch_{slot}_{int(waits)}_{delay}'
                target = f'{name}_target'
                prog.label(f'{name}_lead')
                for _ in range(LEAD):
                    emit(prog, isa.addi(4, 4, 1))
                resume = f'{name}_{slot + 1}'
                emit(prog, isa.Ref(lambda address, labels, resume=resume:
                                   isa.movk(29, labels[resume]), f'movk {resume}'))
                prog.label(f'{name}_raise')
                emit(prog, isa.addi(4, 4, 1))
                emit(prog, isa.addi(4, 4, 1), *([isa.st(7, 15, 1, size=0)] if waits else []))
                prog.label(name)
                stores = [isa.st(4, 12, 0, size=0), isa.st(5, 15, 0, size=0),
                          isa.st(6, 12, 1, size=0)] if waits else [None, None, None]
                delay_ops = [[isa.addi(5, 5, 1)], [isa.addi(6, 6, 1)], [isa.addi(7, 7, 1)]]
                for k in (1, 2):
                    if stores[k]:
                        delay_ops[k - 1].append(stores[k])
                delay_ops[slot - 1].append(isa.mvc_to('istp', 31))
                emit(prog, isa.b(target), *[op for op in stores[:1] if op])
                for k, ops in enumerate(delay_ops):
                    prog.label(f'{name}_{k + 1}')
                    emit(prog, *ops)
                prog.label(f'{name}_4')
                emit(prog, isa.addi(8, 8, 1))  # skipped
                prog.label(target)
                for _ in range(TARGET_RUN):
                    emit(prog, isa.addi(9, 9, 1))
                blocks.append((name, waits, delay))
    finish(prog)

    labels = prog.labels
    script = irq_script(*[(labels[f'{name}_raise'], 1, IRQ_LINE, delay, delay, 0, 0)
                          for name, _, delay in blocks])
    fixed = '+dtcm_fixed=' + ','.join(
        f'{labels[f"{name}_lead"]:x}:1:{STREAM_BASE + BANK * width:x}:16:{BURSTS}:0'
        for name, waits, _ in blocks if waits)

    def sim_check(case_dir, result, params):
        events = trace(case_dir)
        pins = pin_cycles(case_dir)
        problems = []
        if len(pins) != len(blocks):
            problems.append(f'{len(pins)} raises for {len(blocks)} blocks')
        runs = len(sim_lines(case_dir, 'tb control: DTCM FIXED writes'))
        if runs != sum(waits for _, waits, _ in blocks):
            problems.append(f'{runs} DTCM write runs for the blocks with bank waits')
        takes = 0
        last_take = 0
        for index, (cycle, kind, which, resume) in enumerate(events):
            if kind != 'take':
                continue
            takes += 1
            exception = any(what == 'exception' and last_take < at <= cycle
                            for at, what, _, _ in events)
            last_take = cycle
            pin = max((at for line_id, at in pins if line_id == which and at <= cycle),
                      default=None)
            first = next(((at, pc) for at, what, _, pc in events[index + 1:] if what == 'commit'),
                         None)
            if pin is None or first is None or first[1] not in (first_entry, second_entry):
                problems.append(f'take at cycle {cycle}: pin {pin}, next {first}')
                continue
            # an exception since the last entry clears GIE until its RETE
            if not exception and first[0] - pin > LIMIT:
                problems.append(f'line {which} raised at cycle {pin}, before {resume:08x}: the '
                                f'handler at {first[1]:08x} entered EX1 after {first[0] - pin} '
                                f'cycles, the limit is {LIMIT}')
        if takes != len(blocks):
            problems.append(f'{takes} entries for {len(blocks)} raises')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[script, fixed, '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
