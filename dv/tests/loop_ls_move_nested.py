from dv.model import isa
from dv.tests.common import Case, emit, finish, line_bytes, nops, program, steady_loop_check, \
    zero_backedge_arg

OUTER = 40
INNER = 3
INNER_BODY = 4
AFTER = 4          # outer packets after the inner loop
SETUP_AT = {'tail': 5, 'first': 3}  # outer packet of the inner setup


def build(params):
    prog = program(params)
    line = line_bytes(params)
    pairs = []
    bodies = []

    # LOOP1 moves LS1 to its own value in its first packet in every pass, and
    # sets up LOOPI 0 in the packets that the pass no longer records. With the
    # move in p0, p3 is the first of those, which the second case uses.
    for where, setup in SETUP_AT.items():
        for pad in range(2):
            name = f'nested_{where}_{pad}'
            inner = setup + 3
            length = inner + INNER_BODY + AFTER
            emit(prog, isa.Ref(lambda address, labels, name=name:
                               isa.movk(3, labels[f'{name}_0']), f'movk {name}'))
            emit(prog, isa.movk(23, OUTER))
            while prog.addr % line != 4 * pad:
                emit(prog, isa.nop())
            emit(prog, isa.loop(1, f'{name}_0', f'{name}_{length - 1}', 23))
            nops(prog, 2)
            for k in range(length):
                prog.label(f'{name}_{k}')
                if k == 0:
                    emit(prog, isa.mvc_to('ls1', 3))
                elif k == setup:
                    emit(prog, isa.loopi(0, f'{name}_{inner}',
                                         f'{name}_{inner + INNER_BODY - 1}', INNER))
                elif inner <= k < inner + INNER_BODY:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
                else:
                    emit(prog, isa.nop())
            emit(prog, isa.nop())
            pairs += [(f'{name}_{length - 1}', f'{name}_0'),
                      (f'{name}_{inner + INNER_BODY - 1}', f'{name}_{inner}')]
            bodies.append((name, length))
    finish(prog)

    labels = prog.labels
    addresses = [(labels[end], labels[start]) for end, start in pairs]
    spans = [(name, {labels[f'{name}_{k}']: k for k in range(length)})
             for name, length in bodies]
    return Case(prog, sim_check=steady_loop_check(addresses, spans, INNER - 1),
                plusargs=[zero_backedge_arg(addresses), '+commit_trace'])
