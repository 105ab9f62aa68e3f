from dv.model import isa
from dv.tests.common import SCRATCH_V, Case, align, emit, finish, itcm_rewrite_arg, line_bytes, \
    nops, program, sim_lines, zero_backedge_arg

COUNT = 4
BODY = 10          # the move sits in packet 2 and the end in packet 9
FAR_LINES = 9      # lines between a far start and the move, more than the fetch buffer holds
SPARE = 0x600      # lines that the DMA rewrites, never run
SPARE_LINES = 4
PLACES = ('loop', 'fetch', 'far')


def build(params):
    prog = program(params)
    line = line_bytes(params)
    width = params['issue_w']
    far = [isa.addi(9, 9, 1), isa.nop(), isa.vbcst(SCRATCH_V, 0, 'i32')]
    far.append(isa.addi(11, 11, 1) if params['n_salu'] > 1 else isa.ld(10, 12, 0))
    emit(prog, isa.movk(12, 0x2000))
    edges = []
    rewrites = []

    # A move to LS0 or LS1 exactly 7 packets before the end, in the first or
    # a later pass, to a new start that is recorded in the loop buffer, held
    # only by the fetch buffer (the packet ahead of the old start), or in
    # neither (the first of FAR_LINES lines of 4-op packets that run once
    # ahead of the setup). With the DMA, a write of spare ITCM lines starts
    # 0 to 2 packets before the move in its pass.
    for n in (0, 1):
        for place in PLACES:
            for move_pass in (1, 2):
                for lead in (None, 0, 1, 2):
                    name = f'seven_{n}_{place}_{move_pass}_{lead}'
                    start = {'loop': f'{name}_1', 'fetch': f'{name}_ahead',
                             'far': f'{name}_far'}[place]
                    emit(prog, isa.movk(24, 0))
                    emit(prog, isa.Ref(lambda address, labels, start=start:
                                       isa.movk(25, labels[start]), f'movk {start}'))
                    align(prog)
                    if place == 'far':
                        prog.label(f'{name}_far')
                        for _ in range(FAR_LINES * width // len(far)):
                            emit(prog, *far)
                    emit(prog, isa.loopi(n, f'{name}_0', f'{name}_{BODY - 1}', COUNT))
                    emit(prog, isa.nop())
                    prog.label(f'{name}_ahead')
                    emit(prog, isa.nop())
                    for k in range(BODY):
                        prog.label(f'{name}_{k}')
                        if k == 0:
                            emit(prog, isa.cmpi(1, 24, move_pass - 1, 'eq'))
                        elif k == 2:
                            emit(prog, isa.mvc_to(f'ls{n}', 25, g=('p', 1)))
                        elif k == BODY - 1:
                            emit(prog, isa.addi(24, 24, 1))
                        else:
                            emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
                    emit(prog, isa.addi(3, 3, 1))
                    edges += [(f'{name}_{BODY - 1}', f'{name}_0'),
                              (f'{name}_{BODY - 1}', start)]
                    if lead is not None:
                        rewrites.append((f'{name}_{2 - lead}', move_pass))
    finish(prog)

    here = prog.addr
    prog.at(SPARE)
    nops(prog, SPARE_LINES * width)
    prog.at(here)

    labels = prog.labels
    rewrite = itcm_rewrite_arg((labels[trigger], count, SPARE, SPARE_LINES * line)
                               for trigger, count in rewrites)
    backedges = zero_backedge_arg(sorted({(labels[end], labels[start]) for end, start in edges}))

    def sim_check(case_dir, result, params):
        ran = len(sim_lines(case_dir, 'tb control: ITCM rewrite'))
        if ran != len(rewrites):
            return [f'{ran} of {len(rewrites)} ITCM rewrites ran']
        return []

    return Case(prog, sim_check=sim_check, plusargs=[rewrite, backedges, '+commit_trace'])
