from dv.model import isa
from dv.tests.common import emit, finish, padded_loop, program, steady_case

OUTER = 40
INNER = 3
INNER_BODY = 4
AFTER = 4          # outer packets after the inner loop
SETUP_AT = {'tail': 5, 'first': 3}  # outer packet of the inner setup


def build(params):
    prog = program(params)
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
            packets = [[isa.nop()] for _ in range(length)]
            packets[0] = [isa.mvc_to('ls1', 3)]
            packets[setup] = [isa.loopi(0, f'{name}_{inner}',
                                        f'{name}_{inner + INNER_BODY - 1}', INNER)]
            for k in range(inner, inner + INNER_BODY):
                packets[k] = [isa.addi(5 + k % 4, 5 + k % 4, 1)]
            padded_loop(prog, params, 1, name, 23, pad, packets)
            emit(prog, isa.nop())
            pairs += [(f'{name}_{length - 1}', f'{name}_0'),
                      (f'{name}_{inner + INNER_BODY - 1}', f'{name}_{inner}')]
            bodies.append((name, length))
    finish(prog)
    return steady_case(prog, pairs, bodies, INNER - 1)
