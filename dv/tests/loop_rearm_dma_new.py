from dv.model import isa
from dv.tests.common import Case, align, armed_after_rewrite_problems, const, emit, finish, \
    itcm_old_arg, itcm_rewrite_arg, line_bytes, loop_pairs, nops, program, zero_backedge_arg
from dv.tests.loop_setup_dma_new import BASE_REG, LOADED, NEW_STEP, OLD_STEP, STRIDE_REG

BODY = 6
COUNT = 8
PATCHED = (2, BODY - 1)   # never the packet after the shadow of the branch back
ARMING = (('lc0',), ('le0', 'lc0'))


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    blocks = []   # (trigger label, patched label, label of the last arming move)

    const(prog, STRIDE_REG, params['dtcm_banks'] * params['dtcm_bank_w'] // 8)
    const(prog, BASE_REG, 0x8000)
    loads = max(2, 120 // (params['vlen'] // 8 + 1) + 1)

    # LOOP0 runs its body once while the DMA rewrites a line of it, and falls
    # through. After the write response the same body is armed again by
    # moves to LC0 (and LE0), with LS0 left as it was, and entered by a
    # branch. The loop fell through and the branch is a redirect after the
    # write response, so every pass of the armed loop must run the new
    # words. The patched step is guarded off in the first run, which may
    # still see the old words.
    for moves in ARMING:
        for patched in PATCHED:
            name = f'rearm_{"_".join(moves)}_{patched}'
            emit(prog, isa.movk(21, COUNT))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(22, labels[f'{name}_{BODY - 1}']), f'movk {name}'))
            emit(prog, isa.movk(24, 0))
            emit(prog, isa.cmpi(4, 24, 1, 'eq'))
            align(prog)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', 1))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == patched:
                    emit(prog, isa.addi(20, 20, NEW_STEP, g=('p', 4)))
                    olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP, g=('p', 4))))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(24, 24, 1))
            emit(prog, isa.cmpi(3, 24, 2, 'eq'))
            emit(prog, isa.cmpi(4, 24, 1, 'eq'))
            emit(prog, isa.b(f'{name}_done', g=('p', 3)))
            nops(prog, 3)

            for _ in range(loads):
                emit(prog, isa.vlds(LOADED, BASE_REG, STRIDE_REG, 0))
            emit(prog, isa.sync(1 << LOADED, m=True))
            for move in moves:
                if move == moves[-1]:
                    prog.label(f'{name}_armed')
                emit(prog, isa.mvc_to(move, 21 if move == 'lc0' else 22))
            emit(prog, isa.b(f'{name}_0'))
            nops(prog, 3)
            prog.label(f'{name}_done')
            emit(prog, isa.addi(9, 9, 1))
            blocks.append((f'{name}_0', f'{name}_{patched}', f'{name}_armed'))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[patched] // line * line, line)
                               for trigger, patched, _ in blocks)

    # The arming move must commit after the write response, or the branch
    # after it need not be a redirect that follows the write.
    def sim_check(case_dir, result, params):
        return armed_after_rewrite_problems(case_dir, labels, blocks)

    return Case(prog, sim_check=sim_check,
                plusargs=[old, rewrite, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace'])
