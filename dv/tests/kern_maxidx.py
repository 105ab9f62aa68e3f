from dv.kernels import maxidx
from dv.tests.common import BOOT, Case


def build(params):
    kernel = maxidx.build(params, seed=1, boot=BOOT)
    return Case(kernel.program, stop=kernel.end_label, boot=BOOT, max_cycles=100000,
                kernel=(kernel.start_label, kernel.end_label),
                check=lambda dtcm, params: kernel.check(dtcm))
