from dv.model import isa
from dv.tests.common import Case, align, armed_after_rewrite_problems, emit, finish, itcm_old_arg, \
    itcm_rewrite_arg, line_bytes, loop_pairs, nops, program, zero_backedge_arg
from dv.tests.loop_setup_dma_new import BODY, COUNT, NEW_STEP, OLD_STEP, WAIT


def build(params):
    prog = program(params)
    line = line_bytes(params)
    ops = line // 4
    olds = []
    blocks = []  # (trigger label, patched label, label of the move to LC0)
    names = []

    # As in loop_setup_dma_new, but LOOP0 over the body is armed by moves to
    # LS0, LE0 and LC0, as a handler restores a loop, instead of a setup. The
    # write lands while the one-packet wait loop, also LOOP0, is live. No
    # redirect follows the write, so the passes may run the old words as
    # long as each replays the copy that the first pass recorded.
    for pad in (0, 1, ops - 1):
        for patched in (0, BODY - 1):
            name = f'mvc_{pad}_{patched}'
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(21, labels[f'{name}_0']), f'movk {name}'))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(22, labels[f'{name}_{BODY - 1}']), f'movk {name}'))
            emit(prog, isa.movk(23, COUNT))
            align(prog)
            prog.label(f'{name}_trigger')
            emit(prog, isa.loopi(0, f'{name}_wait', f'{name}_wait', WAIT))
            nops(prog, 2)
            prog.label(f'{name}_wait')
            emit(prog, isa.nop())
            align(prog)
            nops(prog, ops + pad)
            emit(prog, isa.mvc_to('ls0', 21))
            emit(prog, isa.mvc_to('le0', 22))
            prog.label(f'{name}_armed')
            emit(prog, isa.mvc_to('lc0', 23))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == patched:
                    emit(prog, isa.addi(20, 20, NEW_STEP))
                    olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP)))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(9, 9, 1))
            blocks.append((f'{name}_trigger', f'{name}_{patched}', f'{name}_armed'))
            names.append(name)
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels[trigger], 1, labels[patched] // line * line, line)
                               for trigger, patched, _ in blocks)

    def sim_check(case_dir, result, params):
        return armed_after_rewrite_problems(case_dir, labels, blocks)

    armed = [(labels[f'{name}_{BODY - 1}'], labels[f'{name}_0']) for name in names]
    backedges = zero_backedge_arg(loop_pairs(prog, params) + armed)
    return Case(prog, sim_check=sim_check, plusargs=[old, rewrite, backedges, '+commit_trace'])
