from dv.tests.common import Case, finish, program
from dv.tests.dma_traffic import body


def build(params):
    prog = program(params)
    body(prog, params)
    finish(prog)
    return Case(prog, traffic=(0x8000, 0x400), plusargs=['+reset_at=150'])
