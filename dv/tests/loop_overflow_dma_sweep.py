from dv.tests.loop_overflow_dma import overflow_case

BODY = 36
OVERFLOW = 32
TRIGGERS = range(18, OVERFLOW)
WRITTEN = (0, OVERFLOW)


def build(params):
    # The trigger moves one packet at a time, so that in some block the DMA
    # write is granted in the cycle in which packet 31 or 32 takes its slot.
    # The write must not change the slot that packet takes.
    return overflow_case(params, 'sweep', BODY, TRIGGERS, WRITTEN, OVERFLOW)
