from dv.gen import gen
from dv.tests.common import Case


def build(params, seed=1):
    return Case(gen.generate(params, seed), boot=gen.BOOT)
