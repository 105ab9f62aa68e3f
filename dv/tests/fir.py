from dv.kernels import fir
from dv.tests.common import BOOT, Case


def build(params):
    kernel = fir.build(params, seed=1, boot=BOOT)
    return Case(kernel.program, stop=kernel.end_label, boot=BOOT, max_cycles=400000,
                kernel=(kernel.start_label, kernel.end_label), mac_busy_min=90,
                check=lambda dtcm, params: kernel.check(dtcm))
