from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, irq_script, log_events, \
    nops, program, vector_entry

LOG = 0x3000
COUNT = 16
BLOCKS = 10


def build(params):
    prog = program(params)
    vector_entry(prog, params, 1, 'irq_handler')
    here = prog.addr
    prog.at(0x800)
    prog.label('irq_handler')
    emit(prog, isa.addi(20, 20, 1))
    emit(prog, isa.reti())
    nops(prog, 3)
    prog.at(here)

    const(prog, 18, LOG)
    emit(prog, isa.movk(1, COUNT))
    emit(prog, isa.movk(2, 1))
    emit(prog, isa.mvc_to('ier', 2))
    emit(prog, isa.mvc_to('csr', 2))

    # LOOP0 is set up with count 1 and packet S raises the count to 16 three
    # packets before the end. Each block raises the irq a cycle later, so one
    # of them pre-empts S+2.
    raises = []
    for block in range(BLOCKS):
        emit(prog, isa.movk(4, 0))
        prog.label(f'setup{block}')
        emit(prog, isa.loopi(0, f'first{block}', f'end{block}', 1))
        prog.label(f's{block}')
        emit(prog, isa.mvc_to('lc0', 1))
        prog.label(f'first{block}')
        emit(prog, isa.addi(5, 5, 1))
        prog.label(f'third{block}')
        emit(prog, isa.addi(6, 6, 1))
        prog.label(f'end{block}')
        emit(prog, isa.addi(4, 4, 1))
        emit(prog, isa.st(4, 18, 1, pi=True))
        nops(prog, 2)
        raises.append((prog.labels[f'setup{block}'], 1, 0, block, block, 0, 0))
    finish(prog)
    labels = prog.labels

    def check(dtcm, params):
        return expect_words(dtcm, LOG, [COUNT] * BLOCKS, 'body passes per block')

    def sim_check(case_dir, result, params):
        returns = {pc for _, _, pc in log_events(case_dir, 'I')}
        if not returns.intersection(labels[f'third{block}'] for block in range(BLOCKS)):
            return ['no irq pre-empted the packet two after the count change']
        return []

    return Case(prog, interrupts=True, check=check, sim_check=sim_check,
                plusargs=[irq_script(*raises), '+ack_check', '+irq_wait_max=3000'])
