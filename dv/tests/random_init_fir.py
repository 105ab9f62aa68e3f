from dataclasses import replace

from dv.tests import fir


def build(params):
    return replace(fir.build(params), random_init=True)
