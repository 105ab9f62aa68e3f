from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    loop_pairs, nops, program, rewrite_count_problems, zero_backedge_arg

BODY = 16
COUNT = 12
NEW_END = 7
WRITE_PASS = 3  # the pass whose first packet starts the DMA write of the line after the new end
OLD_STEP, NEW_STEP = 1, 100


def build(params):
    prog = program(params)
    line = line_bytes(params)
    patched = []  # (address of the patched op, old word)
    rewrites = []  # (label, count, line address)
    names = []

    # The first pass records the whole body. The second moves the end to
    # packet 7, so packets 8 to 15 are released. The DMA then writes the line
    # of packet 8 with the image's words, which differ from the words loaded
    # at start only in packet 8's step, and the guard of that step is true
    # only on the exit path. In the last pass a branch out of the body and
    # back to the end packet is a redirect after the write response, and
    # packet 8 lies in no live body, so the exit must run the new step. Every
    # back-edge, to the first end and to the moved one, takes no cycle.
    for n in (0, 1):
        for pad in (0, 1):
            name = f'stale{n}_{pad}'
            emit(prog, isa.movk(24, 0))
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(9, labels[f'{name}_{NEW_END}']), f'movk {name}'))
            align(prog)
            nops(prog, line // 4 - 3 + pad)
            emit(prog, isa.loopi(n, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
            nops(prog, 2)
            for k in range(BODY):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.cmpi(1, 24, 1, 'eq'))
                elif k == 1:
                    emit(prog, isa.addi(24, 24, 1), isa.mvc_to(f'le{n}', 9, g=('p', 1)))
                elif k == 2:
                    emit(prog, isa.cmpi(3, 24, COUNT, 'eq'))
                elif k == 3:
                    emit(prog, isa.b(f'{name}_far', g=('p', 3)))
                elif k == 8:
                    emit(prog, isa.addi(20 + n, 20 + n, NEW_STEP, g=('p', 3)))
                    patched.append((f'{name}_8', isa.addi(20 + n, 20 + n, OLD_STEP, g=('p', 3))))
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            emit(prog, isa.addi(10, 10, 1))
            rewrites.append((f'{name}_0', WRITE_PASS, f'{name}_8'))
            names.append(name)

            here = prog.addr
            prog.at(0x3000 + 0x100 * (2 * n + pad))
            prog.label(f'{name}_far')
            emit(prog, isa.b(f'{name}_{NEW_END}'))
            nops(prog, 3)
            prog.at(here)
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in patched)
    rewrite = itcm_rewrite_arg((labels[label], count, labels[target] // line * line, line)
                               for label, count, target in rewrites)

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites))

    moved = [(labels[f'{name}_{NEW_END}'], labels[f'{name}_0']) for name in names]
    backedges = zero_backedge_arg(loop_pairs(prog, params) + moved)
    return Case(prog, sim_check=sim_check, plusargs=[old, rewrite, backedges, '+commit_trace'])
