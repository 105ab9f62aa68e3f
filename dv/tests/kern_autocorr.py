from dv.kernels import autocorr
from dv.tests.common import BOOT, Case


def build(params):
    kernel = autocorr.build(params, seed=1, boot=BOOT)
    return Case(kernel.program, stop=kernel.end_label, boot=BOOT, max_cycles=100000,
                kernel=(kernel.start_label, kernel.end_label),
                check=lambda dtcm, params: kernel.check(dtcm))
