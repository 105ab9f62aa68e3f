from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, axi_access_problems, const, emit, expect_words, \
    finish, first_causes, irq_script, line_bytes, logging_handler, model_exception_problems, nops, \
    program, strided_size, trace, vector_entry

LOG = 0x3000
WORD = 0x2000          # DTCM word, misaligned by one in r21
VECTOR_WORD = 0x2100   # address of the post-increment vector load
STRIDED = 0x8000       # one-bank strided loads that keep the vector queue full
AXI_WORD = 0x80000100
ALT_TABLE = 0x6000     # vector table of the double fault
ALT_HANDLER = 0x6800
IRQ_LINE = 1
MISALIGNED, LOOP_OVERFLOW, DOUBLE_FAULT = 3, 5, 15
BODY = 32              # packets ahead of the packet that takes the 33rd slot
SETTLE = 20            # packets after the handler in which the pending irq is taken


def irq_handler(prog, params):
    vector_entry(prog, params, IRQ_LINE + 1, 'irq_handler')
    here = prog.addr
    prog.at(0xA00)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)


def double_fault_handler(prog, params):
    """A second vector table whose exception entry runs a loop that overflows."""
    here = prog.addr
    prog.at(ALT_TABLE + EXC_ENTRY * line_bytes(params))
    emit(prog, isa.b('double_handler'))
    nops(prog, 3)
    prog.at(ALT_HANDLER)
    prog.label('double_handler')
    emit(prog, isa.loopi(0, 'double_start', 'double', 2))
    nops(prog, 2)
    prog.label('double_start')
    for _ in range(BODY):
        emit(prog, isa.addi(1, 1, 1))
    prog.label('double')
    emit(prog, isa.addi(1, 1, 100))
    nops(prog, 3)
    prog.at(here)


def build(params):
    prog = program(params)
    logging_handler(prog, params, ('ecause', 'eaddr', 'ebt', 'ebd'))
    irq_handler(prog, params)
    double_fault_handler(prog, params)
    size = strided_size(params)
    fill = params['vq_depth'] + 2

    const(prog, 18, LOG)
    const(prog, 21, WORD + 1)
    const(prog, 22, AXI_WORD + 1)
    const(prog, 23, VECTOR_WORD)
    const(prog, 10, STRIDED)
    const(prog, 11, params['dtcm_bank_w'] // 8 * params['dtcm_banks'])
    emit(prog, isa.movk(30, 1))
    emit(prog, isa.movk(25, 1 << IRQ_LINE))
    emit(prog, isa.mvc_to('ier', 25))
    emit(prog, isa.vbcst(3, 21, 'i32'))
    nops(prog, 2)

    # VARIANTS
    # (name, ops beside the ADDI in the 33rd packet, strided loads ahead of it,
    # irq raised at the setup and enabled in the 32nd packet, cause, EADDR)
    def after(name):
        return f'{name}_after'

    variants = []
    for irq in (False, True):
        suffix = '_irq' if irq else ''
        variants += [
            ('b' + suffix, [isa.b(after('b' + suffix))], fill, irq, LOOP_OVERFLOW, 0),
            ('br' + suffix, [isa.br(29)], fill, irq, LOOP_OVERFLOW, 0),
            ('sync' + suffix, [isa.sync(0x1E0, m=True)], fill, irq, LOOP_OVERFLOW, 0),
            ('vector' + suffix, [isa.varith(2, 3, 3, 'i32', False, 'add'),
                                 isa.vld(4, 23, 1, e=2, pi=True)], fill, irq, LOOP_OVERFLOW, 0),
        ]
    variants += [
        ('axi', [isa.ld(2, 22, 0)], 0, False, MISALIGNED, AXI_WORD + 1),
        ('guard', [isa.ld(2, 21, 0, g=('p', 7))], 0, False, LOOP_OVERFLOW, 0),
        ('delay', [], 0, False, LOOP_OVERFLOW, 0),
    ]

    expected = []
    for name, ops, strided, irq, cause, address in variants:
        emit(prog, isa.mvc_to('csr', 0))
        emit(prog, isa.movk(1, 0))
        emit(prog, isa.Ref(lambda _, labels, name=name: isa.movk(29, labels[after(name)]),
                           f'movk {name}'))
        prog.label(f'{name}_setup')
        emit(prog, isa.loopi(0, f'{name}_start', f'{name}_fault', 2))
        nops(prog, 2)

        body = [[isa.addi(1, 1, 1)] for _ in range(BODY - strided)]
        body += [[isa.vlds(5 + k % 4, 10, 11, size)] for k in range(strided)]
        if irq:
            body[-1].append(isa.mvc_to('csr', 30))
        if name == 'delay':
            body[-1].append(isa.b('delay_target'))
        prog.label(f'{name}_start')
        for index, packet_ops in enumerate(body):
            if index == BODY - 1:
                prog.label(f'{name}_last')
            emit(prog, *packet_ops)
        prog.label(f'{name}_fault')
        emit(prog, isa.addi(1, 1, 100), *ops)

        # The taken branch of the delay variant is re-armed by RETE and lands
        # after three packets, the third of which may hold no store.
        prog.label(after(name))
        if name == 'delay':
            emit(prog, isa.addi(3, 3, 1))
            emit(prog, isa.addi(3, 3, 1))
            emit(prog, isa.nop())
            emit(prog, isa.addi(14, 14, 1))
            prog.label('delay_target')
        emit(prog, isa.st(1, 18, 1, pi=True))
        if name.startswith('vector'):
            emit(prog, isa.st(23, 18, 1, pi=True))
        if irq:
            nops(prog, SETTLE)
            prog.label(f'{name}_settled')
            emit(prog, isa.nop())

        target = prog.labels.get('delay_target', 0) if name == 'delay' else 0
        expected += [cause, address, target, 3 if name == 'delay' else 0, BODY - strided]
        if name.startswith('vector'):
            expected.append(VECTOR_WORD)
    irq_names = [name for name, _, _, irq, _, _ in variants if irq]
    emit(prog, isa.st(20, 18, 1, pi=True))
    expected.append(len(irq_names))

    # A misaligned load enters the second table's handler, whose 33rd slot
    # faults while exception active is set.
    const(prog, 16, ALT_TABLE)
    emit(prog, isa.mvc_to('istp', 16))
    nops(prog, 2)
    emit(prog, isa.movk(1, 0))
    prog.label('double_trigger')
    emit(prog, isa.ld(2, 21, 0))
    nops(prog, 3)
    finish(prog)
    labels = prog.labels
    causes = {labels[f'{name}_fault']: cause for name, _, _, _, cause, _ in variants}
    causes[labels['double_trigger']] = MISALIGNED
    causes[labels['double']] = DOUBLE_FAULT

    def check(dtcm, params):
        return expect_words(dtcm, LOG, expected,
                            'ECAUSE, EADDR, EBT, EBD, r1 (r23) of each variant and the irq count')

    def sim_check(case_dir, result, params):
        problems = model_exception_problems(case_dir, result)
        raised = first_causes(case_dir)
        for pc, cause in causes.items():
            if raised.get(pc) != cause:
                problems.append(f'exception {raised.get(pc)} at {pc:08x}, expected {cause}')
        if result.log[-1].split()[1:] != ['X', str(DOUBLE_FAULT), f'{labels["double"]:08x}']:
            problems.append(f'the model ends with {result.log[-1]}')

        # The irq is pending in the first EX1 cycle of the 33rd packet, so it
        # must wait for the exception and be taken once RETE sets GIE again.
        events = trace(case_dir)
        for name in irq_names:
            setup = next((cycle for cycle, kind, _, pc in events
                          if kind == 'commit' and pc == labels[f'{name}_setup']), None)
            settled = next((cycle for cycle, kind, _, pc in events
                            if kind == 'commit' and pc == labels[f'{name}_settled']), None)
            fault = next((cycle for cycle, kind, _, pc in events
                          if kind == 'exception' and pc == labels[f'{name}_fault']), None)
            if None in (setup, settled, fault):
                problems.append(f'{name}: setup, exception or settled packet not traced')
                continue
            takes = [(cycle, pc) for cycle, kind, line, pc in events
                     if kind == 'take' and line == IRQ_LINE and setup < cycle < settled]
            if len(takes) != 1:
                problems.append(f'{name}: {len(takes)} takes of irq {IRQ_LINE}, expected 1')
            elif takes[0][0] < fault:
                problems.append(f'{name}: irq taken in cycle {takes[0][0]}, ahead of the '
                                f'exception in cycle {fault}')
            elif not labels[after(name)] <= takes[0][1] <= labels[f'{name}_settled']:
                problems.append(f'{name}: irq taken before {takes[0][1]:08x}, '
                                'not after the handler returned')

        return problems + axi_access_problems(case_dir)

    raises = [(labels[f'{name}_setup'], 1, IRQ_LINE, 0, 0, 0, 0) for name in irq_names]
    return Case(prog, end='double fault', check=check, sim_check=sim_check, interrupts=True,
                plusargs=['+commit_trace', '+ack_check', '+end_at_double_fault',
                          irq_script(*raises)])
