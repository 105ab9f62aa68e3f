from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    nops, program, rewrite_count_problems, zero_backedge_arg
from dv.tests.loop_overlay_rearm import NEW_STEP, OLD_STEP

BODY = 8
COUNT = 10
NEW_END = 4
PASS_REG = 24
# (pass whose first packet starts the write, pass whose packet 0 branches to the new end, or 0)
SHAPES = ((2, 4), (5, 4), (2, 0))


def build(params):
    prog = program(params)
    line = line_bytes(params)
    olds = []
    rewrites = []
    pairs = []

    # The first pass records packets 0 to 7. The second moves LE0 to packet
    # 4, which releases packets 5 to 7. The DMA writes their lines before or
    # after a later pass branches from packet 0 to the new end, a redirect.
    # The last pass falls through at packet 4, and the exit may read the
    # released slots only if no redirect came after their release, so after
    # the branch it must run the new words of packets 5 to 7. The back-edges
    # take no cycle, and so does the exit when no branch was taken. After a
    # branch the exit reads packet 5 from the ITCM, which is not timed.
    for written, branch in SHAPES:
        for pad in (0, 1, 3):
            name = f'redirect_{written}_{branch}_{pad}'
            emit(prog, isa.movk(PASS_REG, 0))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(25, labels[f'{name}_{NEW_END}']), f'movk {name}'))
            emit(prog, isa.cmpi(2, PASS_REG, 1, 'eq'))
            emit(prog, isa.cmpi(1, PASS_REG, branch - 1, 'eq'))
            align(prog)
            nops(prog, pad)
            emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.b(f'{name}_{NEW_END}', g=('p', 1)),
                         isa.addi(PASS_REG, PASS_REG, 1))
                elif k == 1:
                    emit(prog, isa.mvc_to('le0', 25, g=('p', 2)))
                elif k == 2:
                    emit(prog, isa.cmpi(2, PASS_REG, 1, 'eq'))
                elif k == 3:
                    emit(prog, isa.cmpi(1, PASS_REG, branch - 1, 'eq'))
                elif k > NEW_END:
                    emit(prog, isa.addi(20, 20, NEW_STEP + k))
                    olds.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP + k)))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(9, 9, 1))
            low = prog.labels[f'{name}_{NEW_END + 1}'] // line * line
            high = (prog.labels[f'{name}_{BODY - 1}'] // line + 1) * line
            rewrites.append((f'{name}_0', written, low, high - low))
            pairs += [(f'{name}_{BODY - 1}', f'{name}_0'), (f'{name}_{NEW_END}', f'{name}_0')]
            if not branch:
                pairs.append((f'{name}_{NEW_END}', f'{name}_{NEW_END + 1}'))
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in olds)
    rewrite = itcm_rewrite_arg((labels[trigger], seen, low, size)
                               for trigger, seen, low, size in rewrites)
    backedges = zero_backedge_arg([(labels[end], labels[start]) for end, start in pairs])

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites))

    return Case(prog, sim_check=sim_check, plusargs=[old, rewrite, backedges, '+commit_trace'])
