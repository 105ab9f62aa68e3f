from dv.kernels import vq
from dv.tests.common import BOOT, Case


def build(params):
    kernel = vq.build(params, seed=1, boot=BOOT)
    return Case(kernel.program, stop=kernel.end_label, boot=BOOT, max_cycles=200000,
                kernel=(kernel.start_label, kernel.end_label),
                check=lambda dtcm, params: kernel.check(dtcm))
