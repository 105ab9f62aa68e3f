from dv.tests.common import Case
from dv.tests.reset_axi_outstanding import RESET_PLUSARGS, TRAFFIC, bus_program, \
    second_run_problems


def build(params):
    # Loads only, so that the first run leaves the slave memory as the model sees it.
    prog = bus_program(params, stores=False)
    return Case(prog, traffic=TRAFFIC,
                sim_check=lambda case_dir, result, params: second_run_problems(case_dir, result),
                plusargs=RESET_PLUSARGS + ['+reset_at=150'])
