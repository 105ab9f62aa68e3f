from dv.model import isa
from dv.tests.common import Case, align, emit, finish, irq_script, itcm_old_arg, itcm_rewrite_arg, \
    line_bytes, loop_pairs, nops, program, rewrite_count_problems, vector_entry, zero_backedge_arg
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP, RUN_REG

BODY = 6
COUNT = 8
PATCHED = (0, 2, BODY - 1)
RAISES = ((1, 1), (4, 1), (0, 3), (3, 5))   # (body packet, pass) whose commit raises irq 0
HANDLER_WAIT = 40


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    rewrites = []
    raises = []

    # The handler's first packet starts the DMA write of the interrupted
    # loop's lines, and the handler runs long enough for the response to
    # come before its return.
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(30, 30, 1))
    nops(prog, HANDLER_WAIT)
    prog.label('irq_return')
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.mvc_to('csr', 1))

    # An irq is taken inside LOOP0, and the return lands back in the body
    # after the write. The loop is live throughout, so every packet that it
    # recorded before the interrupt must replay its old copy until the loop
    # falls through. A packet first run after the return is fetched after
    # that redirect and must run the new words. The block then runs again
    # after a branch, and every pass must run the new words.
    for packet, seen in RAISES:
        for patched in PATCHED:
            name = f'ret_{packet}_{seen}_{patched}'
            emit(prog, isa.movk(RUN_REG, 0))
            align(prog)
            prog.label(f'{name}_setup')
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == patched:
                    emit(prog, isa.addi(20, 20, NEW_STEP + k))
                    olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP + k)))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(RUN_REG, RUN_REG, 1))
            emit(prog, isa.cmpi(4, RUN_REG, 2, 'eq'))
            emit(prog, isa.b(f'{name}_done', g=('p', 4)))
            nops(prog, 3)
            emit(prog, isa.b(f'{name}_setup'))
            nops(prog, 3)
            prog.label(f'{name}_done')
            emit(prog, isa.addi(9, 9, 1))
            low = prog.labels[f'{name}_0'] // line * line
            high = (prog.labels[f'{name}_{BODY - 1}'] // line + 1) * line
            rewrites.append((len(rewrites) + 1, low, high - low))
            raises.append((f'{name}_{packet}', seen))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels['irq_handler'], count, low, size)
                               for count, low, size in rewrites)
    script = irq_script(*[(labels[label], seen, 0, 0, 0, 0, 0) for label, seen in raises])

    # Each write must respond before the return of its handler, or the
    # block does not test a return into rewritten lines.
    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(rewrites))
        returns, written, takes = [], [], 0
        for text in (case_dir / 'rtl.log').read_text().splitlines():
            fields = text.split()
            if fields[1] == '@' and int(fields[2], 16) == labels['irq_return']:
                returns.append(int(fields[0]))
            elif fields[1] == 'W':
                written.append(int(fields[0]))
            elif fields[1] == 'I':
                takes += 1
        if takes != len(raises):
            problems.append(f'{takes} interrupts taken, expected {len(raises)}')
        for block, (count, back) in enumerate(zip(written, returns)):
            if count > back:
                problems.append(f'write {block} responded at packet {count}, after the return '
                                f'at packet {back}')
        return problems

    return Case(prog, interrupts=True, sim_check=sim_check,
                plusargs=[old, rewrite, script, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace', '+ack_check', '+irq_wait_max=3000'])
