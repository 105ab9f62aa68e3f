from dv.model import isa
from dv.tests.common import Case, align, emit, finish, model_exception_problems, nops, program, \
    skipping_handler

PASS_REG, VISIT_REG = 24, 25
# name: (body, count, {branch packet: (guard, register, value, target)})
SHAPES = {
    'gap': (40, 3, {3: (3, PASS_REG, 1, 24)}),
    'revisit': (40, 2, {12: (3, VISIT_REG, 0, 4)}),
    'revisit_fit': (24, 2, {20: (3, VISIT_REG, 0, 2)}),
    'alternate': (48, 3, {3: (3, PASS_REG, 1, 26), 12: (5, PASS_REG, 2, 44)}),
}


def build(params):
    prog = program(params)
    skipping_handler(prog, params)

    # Branches inside the body make the passes run different packets, or
    # the same packets twice, with no DMA write anywhere. Slots follow the
    # packets as they run and each back-edge returns to slot 0, so a packet
    # run twice in a pass takes two slots and a skipped one takes none. The
    # pass count sits in packet 0, which no branch lands on,
    # and the packet after a branch counts its visits. The model gives the
    # exceptions.
    for name, (body, count, branches) in SHAPES.items():
        setters = {packet - 2: packet for packet in branches}
        visits = {packet + 1 for packet, (_, register, _, _) in branches.items()
                  if register == VISIT_REG}
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(29, labels[f'{name}_after']), f'movk {name}'))
        emit(prog, isa.movk(PASS_REG, 0))
        emit(prog, isa.movk(VISIT_REG, 0))
        align(prog)
        emit(prog, isa.loopi(0, f'{name}_0', f'{name}_{body - 1}', count))
        nops(prog, 2)
        for k in range(body):
            prog.label(f'{name}_{k}')
            if k == 0:
                emit(prog, isa.addi(PASS_REG, PASS_REG, 1))
            elif k in setters:
                guard, register, value, _ = branches[setters[k]]
                emit(prog, isa.cmpi(guard, register, value, 'eq'))
            elif k in branches:
                guard, _, _, target = branches[k]
                emit(prog, isa.b(f'{name}_{target}', g=('p', guard)))
            elif k in visits:
                emit(prog, isa.addi(VISIT_REG, VISIT_REG, 1))
            else:
                emit(prog, isa.addi(1 + k % 4, 1 + k % 4, 1))
        prog.label(f'{name}_after')
        emit(prog, isa.mvc_from(6, 'lc0'))
    finish(prog)

    def sim_check(case_dir, result, params):
        return model_exception_problems(case_dir, result)

    return Case(prog, sim_check=sim_check)
