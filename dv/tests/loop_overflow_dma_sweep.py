from dv.tests.loop_overflow_dma import overflow_case

BODY = 36
OVERFLOW = 32
TRIGGERS = range(18, OVERFLOW)
WRITTEN = (0, OVERFLOW)


def build(params):
    # The trigger moves one packet at a time, so that in some block the DMA
    # write is granted in the cycle in which packet 31 or 32 is captured.
    # The drop of the loop buffer must not lose that packet's count.
    return overflow_case(params, 'sweep', BODY, TRIGGERS, WRITTEN, OVERFLOW)
