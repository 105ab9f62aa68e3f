from dv.model import isa
from dv.tests.common import Case, align, emit, finish, itcm_old_arg, itcm_rewrite_arg, line_bytes, \
    loop_pairs, nops, program, rewrite_count_problems, zero_backedge_arg

BODY = 16
COUNT = 8
PATCHED = 13     # packet whose step differs between the loaded words and the image
REENTER = 12     # the last pass branches out of the body and back to this packet
OLD_STEP, NEW_STEP = 1, 100


def build(params):
    prog = program(params)
    line = line_bytes(params)
    patched = []
    rewrites = []

    # The DMA writes the line of packet 13 with the image's words while the
    # first pass runs, from a trigger that moves along the pass, so that in
    # some block the write lands after fetch has read the line and before the
    # packet is recorded. The first pass may run either copy, and every later
    # pass must replay the one it recorded. The step is guarded off until the
    # last pass, which leaves the body by a branch and comes back to packet
    # 12. Packets 12 and 13 then take slots that held other packets, so they
    # are fetched after the redirect and the new step must run.
    for trigger in range(PATCHED):
        name = f'capture_{trigger}'
        emit(prog, isa.movk(24, 0))
        align(prog)
        nops(prog, line // 4 - 3)
        emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
        nops(prog, 2)
        for k in range(BODY):
            prog.label(f'{name}_{k}')
            if k == 0:
                emit(prog, isa.addi(24, 24, 1))
            elif k == 1:
                emit(prog, isa.cmpi(3, 24, COUNT, 'eq'))
            elif k == 3:
                emit(prog, isa.b(f'{name}_far', g=('p', 3)))
            elif k == PATCHED:
                emit(prog, isa.addi(20, 20, NEW_STEP, g=('p', 3)))
                patched.append((f'{name}_{k}', isa.addi(20, 20, OLD_STEP, g=('p', 3))))
            else:
                emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
        emit(prog, isa.addi(10, 10, 1))
        rewrites.append((f'{name}_{trigger}', f'{name}_{PATCHED}'))

        here = prog.addr
        prog.at(0x3000 + 0x40 * trigger)
        prog.label(f'{name}_far')
        emit(prog, isa.b(f'{name}_{REENTER}'))
        nops(prog, 3)
        prog.at(here)
    finish(prog)

    labels = prog.labels
    old = itcm_old_arg((labels[label], word) for label, word in patched)
    rewrite = itcm_rewrite_arg((labels[label], 1, labels[target] // line * line, line)
                               for label, target in rewrites)

    def sim_check(case_dir, result, params):
        return rewrite_count_problems(case_dir, len(rewrites))

    return Case(prog, sim_check=sim_check,
                plusargs=[old, rewrite, zero_backedge_arg(loop_pairs(prog, params)),
                          '+commit_trace'])
