from dv.model import isa
from dv.tests.common import Case, align, armed_after_rewrite_problems, const, emit, finish, \
    itcm_old_arg, itcm_rewrite_arg, line_bytes, loop_pairs, nops, program, zero_backedge_arg

BODY = 6
COUNT = 8
WAIT = 100       # passes of the one-packet wait loop
OLD_STEP, NEW_STEP = 1, 100
STRIDE_REG, BASE_REG = 22, 23
LOADED = 13      # vector register that only the strided loads write


def body(prog, name, patched, olds):
    """LOOP0 over BODY one-op packets, the patched one stepping r20."""
    emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
    nops(prog, 2)
    for k in range(BODY):
        prog.label(f'{name}_{k}')
        if k == patched:
            emit(prog, isa.addi(20, 20, NEW_STEP))
            olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP)))
        else:
            emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
    emit(prog, isa.addi(9, 9, 1))


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops = line // 4
    olds = []       # (label, old word) loaded in place of the image's word
    blocks = []     # (trigger label, patched label, setup label)

    # Strided byte loads that all fall in one bank keep a SYNC waiting for
    # many cycles while the fetch buffer holds the lines after it.
    const(prog, STRIDE_REG, params['dtcm_banks'] * params['dtcm_bank_w'] // 8)
    const(prog, BASE_REG, 0x8000)
    loads = max(2, 120 // (params['vlen'] // 8 + 1) + 1)

    # The DMA rewrites the line of one body packet while the core waits in
    # a one-packet loop whose lines do not reach that line. LOOP0 over the
    # body is set up after the write response, with no redirect between, so
    # the first pass may run the words that fetch read before the write and
    # every later pass must replay what the first pass recorded.
    for pad in (0, 1, ops - 1):
        for patched in (0, 2, BODY - 1):
            name = f'wait_{pad}_{patched}'
            align(prog)
            prog.label(f'{name}_trigger')
            emit(prog, isa.loopi(0, f'{name}_wait', f'{name}_wait', WAIT))
            nops(prog, 2)
            prog.label(f'{name}_wait')
            emit(prog, isa.nop())
            align(prog)
            nops(prog, ops + pad)
            prog.label(f'{name}_setup')
            body(prog, name, patched, olds)
            blocks.append((f'{name}_trigger', f'{name}_{patched}', f'{name}_setup'))

    # The same with no loop live at all, behind a SYNC on strided loads.
    for pad in (0, 1, ops - 1):
        for patched in (0, 2, BODY - 1):
            name = f'sync_{pad}_{patched}'
            align(prog)
            nops(prog, pad)
            prog.label(f'{name}_trigger')
            emit(prog, isa.nop())
            for _ in range(loads):
                emit(prog, isa.vlds(LOADED, BASE_REG, STRIDE_REG, 0))
            emit(prog, isa.sync(1 << LOADED, m=True))
            prog.label(f'{name}_setup')
            body(prog, name, patched, olds)
            blocks.append((f'{name}_trigger', f'{name}_{patched}', f'{name}_setup'))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[patched] // line * line, line)
                               for trigger, patched, _ in blocks)

    # The setup must commit after the write response, or the block does not
    # test a loop armed on words that have already changed.
    def sim_check(case_dir, result, params):
        return armed_after_rewrite_problems(case_dir, labels, blocks)

    return Case(prog, sim_check=sim_check,
                plusargs=[old, rewrite, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace'])
