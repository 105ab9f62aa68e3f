from dv.kernels import fir
from dv.tests.common import BOOT, Case


def build(params):
    kernel = fir.build(params, seed=1, boot=BOOT)

    # One 128-bit beat every 2 cycles into the upper half of the DTCM, which the
    # kernel never reads or writes.
    return Case(kernel.program, stop=kernel.end_label, boot=BOOT, max_cycles=400000,
                kernel=(kernel.start_label, kernel.end_label), mac_busy_min=85, traffic=kernel.dma_region,
                plusargs=['+bg_beat_every=2'],
                check=lambda dtcm, params: kernel.check(dtcm))
