from dv.model import isa
from dv.tests.common import Case, const, emit, expect_words, finish, itcm_old_arg, log_events, \
    logging_handler, nops, program, wait_loop

LOG = 0x3000
LOOP_OVERFLOW = 5
BODY = 33              # packets from the loop start to the end packet, which takes the 33rd slot
SETUPS = (0x94, 0x84, 0x34)   # bytes below the top, in the order the placements run
PATCHES = {0x84: 0x90, 0x34: 0x40}   # setup -> first byte below the top patched before it runs
PATCH = 32
LOW_END = 0x58         # last body packet above the top


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    labels = prog.labels
    logging_handler(prog, params, ('ecause', 'epc'))

    # TOP OF THE ITCM
    # ADDI r1 packets fill the words from 0x94 below the top to 0x58, but for
    # the three setups. The loaded words hold ADDIs where the later two
    # setups go, and the DMA writes each of them while the core is halted
    # before that placement runs, since every setup lies in the body of the
    # placement before it.
    setups = [top - below for below in SETUPS]
    special = {}
    for setup in setups:
        special[setup] = isa.loopi(0, 3, BODY - 1, 2)
        special[setup + 4] = isa.movk(26, 0)
        special[setup + 8] = isa.nop()
    addi = isa.packet([isa.addi(1, 1, 1)])[0]
    loaded = {setup + offset: addi for setup in setups[1:] for offset in (0, 4, 8)}

    here = prog.addr
    for address in range(top - SETUPS[0], top + LOW_END + 4, 4):
        prog.at(address % top)
        emit(prog, special.get(address, isa.addi(1, 1, 1)))

    # A loop that raises no overflow falls through to here.
    emit(prog, isa.br(29))
    nops(prog, 3)
    prog.at(here)

    # PLACEMENTS
    const(prog, 18, LOG)
    emit(prog, isa.movk(27, 0))
    for index, (below, setup) in enumerate(zip(SETUPS, setups)):
        if below in PATCHES:
            wait_loop(prog, 100)
            prog.label(f'patch_{index}')
            nops(prog, 8)
        emit(prog, isa.movk(1, 0))
        const(prog, 16, setup)
        emit(prog, isa.Ref(lambda address, labels, index=index:
                           isa.movk(29, labels[f'resume_{index}']), f'movk resume_{index}'))
        emit(prog, isa.br(16))
        nops(prog, 3)

        # The handler resumes here with LOOP0 still live over the body, so
        # its count is cleared before the next setup, which lies in that body.
        prog.label(f'resume_{index}')
        emit(prog, isa.mvc_to('lc0', 27))
        emit(prog, isa.st(1, 18, 1, pi=True))
    finish(prog)

    faults = [(setup + 12 + 4 * (BODY - 1)) % top for setup in setups]
    expected = []
    for fault in faults:
        expected += [LOOP_OVERFLOW, fault, BODY - 1]
    halts = ','.join(f'{labels[f"patch_{index}"]:x}:1:0:{top - PATCHES[below]:x}:{PATCH:x}'
                     for index, below in enumerate(SETUPS) if below in PATCHES)

    # The placements run the loaded words, which only a simulation loads, so
    # the log is checked after it.
    def sim_check(case_dir, result, params):
        problems = expect_words(result.dtcm, LOG, expected,
                                'ECAUSE, EPC and r1 after each placement')
        raised = [(cause, pc) for _, cause, pc in log_events(case_dir, 'X')]
        wanted = [(LOOP_OVERFLOW, fault) for fault in faults]
        if raised != wanted:
            problems.append(f'exceptions {[(cause, hex(pc)) for cause, pc in raised]}, expected '
                            f'{[(cause, hex(pc)) for cause, pc in wanted]}')
        events = [line.split()[1:] for line in result.log if line.split()[1] in ('W', 'H')]
        kinds = [' '.join(fields[:2]) if fields[0] == 'H' else 'W' for fields in events]
        if kinds != ['H halt', 'W', 'H run'] * len(PATCHES):
            problems.append(f'halt and write lines {kinds}, expected a halt, the patch and '
                            f'the resume before each of the last two placements')
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[itcm_old_arg(sorted(loaded.items())), f'+halt_at={halts}'])
