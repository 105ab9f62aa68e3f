from dv.model import isa
from dv.tests.common import Case, align, const, emit, finish, load_vectors, log_events, nops, \
    program, skipping_handler, vector_fill

DATA = 0x2000
SCRATCH = 0x6000   # stores of the faulting packets, which must never land
SAVE = 0x8000      # every vector register, lane predicate and accumulator at the end
DATA_REG, SCRATCH_REG, SAVE_REG, RESUME_REG = 20, 21, 22, 29
LOADED = range(15)
LOOP_PASSES = 4
REAL = ('i8', 'i16', 'i32')
TYPES = REAL + ('c16',)


def varith_raw(vd, va, vb, t, s, fn):
    body = (vd << 15) | (va << 11) | (vb << 7) | (isa.ETYPE[t] << 5) | (s << 4) | fn
    return isa.encode(isa.CLS_VALU, 0, body)


def undefined_ops():
    """(name, op word builder taking vd, va, vb) of every VALU combination the ISA leaves open."""
    ops = []
    for t in TYPES:
        for fn in range(10, 16):
            ops.append((f'varith_{t}_fn{fn}', lambda d, a, b, t=t, fn=fn:
                        varith_raw(d, a, b, t, fn & 1, fn)))
    for t in REAL:
        for s in (0, 1):
            ops.append((f'conj_{t}_s{s}', lambda d, a, b, t=t, s=s:
                        isa.varith(d, a, b, t, s, 'conj')))
        for fn in ('min', 'max', 'avg', 'minu', 'maxu'):
            ops.append((f'{fn}_{t}_sat', lambda d, a, b, t=t, fn=fn:
                        isa.varith(d, a, b, t, 1, fn)))
    for fn in ('min', 'max', 'abs', 'avg', 'minu', 'maxu'):
        for s in (0, 1):
            ops.append((f'{fn}_c16_s{s}', lambda d, a, b, fn=fn, s=s:
                        isa.varith(d, a, b, 'c16', s, fn)))
    for t in TYPES:
        for fn in ('min', 'max'):
            ops.append((f'variths_{fn}_{t}_sat', lambda d, a, b, t=t, fn=fn:
                        isa.variths(d, a, 5, t, 1, fn)))
    for fn in ('min', 'max'):
        ops.append((f'variths_{fn}_c16', lambda d, a, b, fn=fn: isa.variths(d, a, 5, 'c16', 0, fn)))
    for kind in ('sll', 'sllsat'):
        for rnd in (1, 2, 3):
            ops.append((f'vshi_{kind}_rnd{rnd}', lambda d, a, b, kind=kind, rnd=rnd:
                        isa.vshi(d, a, 3, 'i16', kind, rnd)))
        ops.append((f'vshr_{kind}_rnd1', lambda d, a, b, kind=kind:
                    isa.vshr(d, a, 5, 'i32', kind, 1)))
    for fn in (5, 6, 7):
        ops.append((f'vlogic_fn{fn}', lambda d, a, b, fn=fn:
                    isa.encode(isa.CLS_VALU, 6, (d << 15) | (a << 11) | (b << 7) | fn)))
    return ops


def faulting(prog, params, label, word, vd, va):
    """The resume address, then one packet holding the undefined op."""
    resume = isa.Ref(lambda address, labels: isa.movk(RESUME_REG, labels[label]), f'movk {label}')
    emit(prog, resume, isa.vld(vd, DATA_REG, 0))
    companions = [isa.addi(7, 7, 1), isa.vst(vd, SCRATCH_REG, 0), isa.vmacs(1, va, 7)]
    emit(prog, word, *companions[:params['issue_w'] - 1])
    prog.label(label)


def save_state(prog, params):
    vbytes = params['vlen'] // 8
    step = vbytes // 4
    const(prog, SAVE_REG, SAVE)
    emit(prog, isa.sync(0xFFFF, m=True))
    for v in range(16):
        emit(prog, isa.vst(v, SAVE_REG, step, e=2, pi=True))
    for lp in range(8):
        emit(prog, isa.vlpmov(0, 0, lp))
        vector_fill(prog, 1)
        emit(prog, isa.vst(0, SAVE_REG, step, e=2, pi=True))
    for ac in range(8):
        for part in range(3):
            emit(prog, isa.vaccr(0, part, ac, part))
        vector_fill(prog, 1)
        for part in range(3):
            emit(prog, isa.vst(part, SAVE_REG, step, e=2, pi=True))


def build(params):
    prog = program(params)
    skipping_handler(prog, params, RESUME_REG)
    ops = undefined_ops()
    faults = []   # labels after the faulting packets

    # STATE
    load_vectors(prog, params, DATA_REG, DATA, LOADED)
    emit(prog, isa.vbcst(15, 0, 'i32'))
    for lp in range(8):
        emit(prog, isa.vcmp(lp, lp, lp + 1, lp % 4, lp), isa.vmac(lp, lp, lp + 2, ow=True))
    vector_fill(prog, 4)
    const(prog, DATA_REG, DATA)
    const(prog, SCRATCH_REG, SCRATCH)
    emit(prog, isa.movk(5, 0x1234))
    emit(prog, isa.cmpi(1, 0, 0, 'ne'))

    # EVERY COMBINATION
    # Each sits in a packet with a SALU op, a vector store and a MAC, behind
    # a vector load still in flight, so that a partial commit or a lost
    # vector op shows in the log or the saved state.
    for index, (name, make) in enumerate(ops):
        vd, va = index % 15, (index + 3) % 15
        label = f'after_{name}'
        faulting(prog, params, label, make(vd, va, (index + 7) % 15), vd, va)
        faults.append(label)

    # GUARDED OFF
    for index, (name, make) in enumerate(ops[::7]):
        label = f'after_off_{name}'
        vd = index % 15
        resume = isa.Ref(lambda address, labels, label=label: isa.movk(RESUME_REG, labels[label]),
                         f'movk {label}')
        emit(prog, resume)
        emit(prog, make(vd, 1, 2) | isa._guard(('p', 1)), isa.addi(8, 8, 1))
        prog.label(label)
        faults.append(label)

    # IN THE DELAY PACKETS OF A TAKEN BRANCH AND IN A LOOP BODY
    for slot in (1, 2, 3):
        name, make = ops[slot * 11]
        label = f'after_delay{slot}_{name}'
        resume = isa.Ref(lambda address, labels, label=label: isa.movk(RESUME_REG, labels[label]),
                         f'movk {label}')
        emit(prog, resume)
        emit(prog, isa.b(f'landed{slot}'))
        nops(prog, slot - 1)
        emit(prog, make(4, 1, 2))
        prog.label(label)
        nops(prog, 3 - slot)
        emit(prog, isa.addi(9, 9, 100))
        prog.label(f'landed{slot}')
        emit(prog, isa.addi(9, 9, 1))
        faults.append(label)
    align(prog)
    emit(prog, isa.loopi(0, 'body', 'body_end', LOOP_PASSES))
    nops(prog, 2)
    prog.label('body')
    emit(prog, isa.Ref(lambda address, labels: isa.movk(RESUME_REG, labels['body_end']), 'movk'))
    emit(prog, ops[5][1](6, 1, 2), isa.addi(10, 10, 1))
    prog.label('body_end')
    emit(prog, isa.addi(11, 11, 1))
    faults.append('body_end')

    save_state(prog, params)
    finish(prog)

    # What software may rely on, read from the testbench's log apart from
    # the model: cause 1 only, once for each faulting packet, and no write
    # logged for a packet that raised.
    def sim_check(case_dir, result, params):
        problems = []
        written = set()
        for line in (case_dir / 'rtl.log').read_text().splitlines():
            fields = line.split()
            if len(fields) > 2 and fields[1] not in ('X', 'I', '@'):
                written.add(int(fields[0]))
        events = log_events(case_dir, 'X')
        for packet, cause, pc in events:
            if cause != 1:
                problems.append(f'exception cause {cause} at {pc:08x}')
            if packet in written:
                problems.append(f'packet {packet} at {pc:08x} raised and logged writes')
        if len(events) != len(faults) + LOOP_PASSES - 1:
            problems.append(f'{len(events)} exceptions, expected {len(faults) + LOOP_PASSES - 1}')
        return problems

    return Case(prog, sim_check=sim_check)
