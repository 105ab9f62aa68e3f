from dv.tests.return_timing import timed_returns


def build(params):
    return timed_returns(params, rearm=True)
