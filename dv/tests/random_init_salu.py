from dataclasses import replace

from dv.tests import salu


def build(params):
    return replace(salu.build(params), random_init=True)
