from dv.model import isa
from dv.tests.common import Case, const, emit, finish, itcm_old_arg, last_pass_problems, nops, \
    pass_time_problems, program, read_words, rewrite_count_problems, trace, wait_loop, \
    zero_backedge_arg

COUNT = 40
BODY = 12
PADS = 2           # NOP packets between the setup and p0
LOG = 0x2000       # CYCLO of every pass, one block per placement
# (setup in bytes below the top, address of the branch back), in the order
# they run; the first placement falls through NOPs to the branch of the
# second, because the third holds its ST at the first exit address
PLACEMENTS = ((0x38, 0x18), (0x24, 0x18), (0x0c, 0x30))


def placement_words(top, setup, branch):
    """Words by address of one placement: the setup, the body and the path to the branch back."""
    words = {setup: isa.loop(0, 1 + PADS, BODY - 1, 23)}
    address = setup + 4
    for k in range(PADS + BODY):
        words[address % top] = isa.nop()
        address += 4
    start = (setup + 4 * (1 + PADS)) % top
    words[start] = isa.mvc_from(24, 'cyclo')
    words[(start + 4) % top] = isa.st(24, 20, 1, pi=True)
    while address % top != branch:
        words[address % top] = isa.nop()
        address += 4
    words[branch] = isa.br(17)
    for k in range(1, 4):
        words[branch + 4 * k] = isa.nop()
    return words


def build(params):
    prog = program(params)
    top = params['itcm_bytes']
    labels = prog.labels

    # WORDS OF THE PLACEMENTS
    # The placements overlap, so the image holds the words of the last one to
    # run at each address and the first words are loaded in their place. The
    # DMA writes the image's words back during a halt before each placement
    # that needs them. Ranges are split at the top because a write cannot wrap.
    placements = []
    history = {}
    for number, (below, branch) in enumerate(PLACEMENTS):
        setup = top - below
        start = (setup + 4 * (1 + PADS)) % top
        end = (start + 4 * (BODY - 1)) % top
        placements.append((f'below_{below:x}', setup, start, end))
        for address, word in placement_words(top, setup, branch).items():
            values = history.setdefault(address, [])
            if not values or values[-1][1] != word:
                values.append((number, word))
    changes = {}
    for address, values in history.items():
        if len(values) > 2:
            raise ValueError(f'ITCM word {address:#x} needs more than two values')
        if len(values) == 2:
            changes.setdefault(values[1][0], []).append(address)
    patches = {}
    for number, addresses in changes.items():
        for high in (False, True):
            part = [address for address in addresses if (address >= top // 2) == high]
            if part:
                first, last = min(part), max(part) + 4
                if any(values[-1][0] > number for address, values in history.items()
                       if first <= address < last and len(values) == 2):
                    raise ValueError(f'patch {first:#x} covers a later change')
                patches.setdefault(number, []).append((first, last - first))

    here = prog.addr
    for address, values in history.items():
        prog.at(address)
        emit(prog, values[-1][1])
    prog.at(here)
    loaded = sorted((address, values[0][1]) for address, values in history.items()
                    if len(values) == 2)

    # RUNS
    # The model takes new words for packets up to 64 packets ahead of their
    # write, so each patch follows a wait loop to keep the old words checked.
    halts = []
    for number, (name, setup, start, end) in enumerate(placements):
        if number in patches:
            wait_loop(prog, 100)
            for index, (address, size) in enumerate(patches[number]):
                prog.label(f'{name}_patch_{index}')
                halts.append((f'{name}_patch_{index}', address, size))
                nops(prog, 8)
        const(prog, 20, LOG + 4 * COUNT * number)
        emit(prog, isa.movk(23, COUNT))
        const(prog, 16, setup)
        emit(prog, isa.Ref(lambda address, labels, name=name:
                           isa.movk(17, labels[f'{name}_back']), f'movk {name}'))
        emit(prog, isa.br(16))
        nops(prog, 3)
        prog.label(f'{name}_back')
    finish(prog)

    halt = '+halt_at=' + ','.join(f'{labels[label]:x}:1:0:{address:x}:{size:x}'
                                  for label, address, size in halts)
    pairs = [(end, start) for _, _, start, end in placements]

    def sim_check(case_dir, result, params):
        problems = rewrite_count_problems(case_dir, len(halts))
        events = trace(case_dir)
        for number, (name, _, start, end) in enumerate(placements):
            stamps = read_words(result.dtcm, LOG + 4 * COUNT * number, COUNT)
            expected = [(f'pass {k}', BODY) for k in range(1, COUNT)]
            problems += pass_time_problems(name, stamps, expected)
            problems += last_pass_problems(events, name, start, (end + 4) % top, BODY)
        return problems

    return Case(prog, sim_check=sim_check,
                plusargs=[itcm_old_arg(loaded), halt, zero_backedge_arg(pairs),
                          '+commit_trace'])
