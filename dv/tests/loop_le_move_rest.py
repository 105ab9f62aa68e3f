from dv.model import isa
from dv.tests.common import emit, finish, moved_rest_case, placed_loop_setup, program, wait_loop
COUNT = 20
SPARE = 0x600      # lines whose first words the DMA rewrites, never run
BEATS = 16         # word beats of each FIXED burst
BURST_CYCLES = 40  # about how long a burst of word beats takes to the ITCM
LE_REGS = (4, 6)   # hold the new ends of the two moves to LE0

# (name, body packets, packet of the move to LS0, (packet of a move to LE0, new end packet)...,
# two-op end packet)
VARIANTS = (
    ('cross', 12, 0, ((7, 15),), True),
    ('second', 16, 4, ((9, 19), (12, 27)), False),
)


def build(params):
    prog = program(params)
    runs = []

    # Each loop moves LS0 to its own value in every pass, so F0 goes back for
    # the rest line at the first rest packet of the first pass, and then moves
    # LE0 once the rest has begun. In cross the new end packet has two ops, so
    # that it reaches into the next line where the setup leaves it at the last
    # word of a line. In second a move to a later LE0 is followed by one that
    # takes the end two lines further, past the lines that F0 had fetched
    # before the rest line, so F0 must go back for the rest line again. Every
    # pass makes the same moves. The DMA holds the bank of the first rest
    # packet.
    for variant, body, move, ends, wide in VARIANTS:
        last = max(end for _, end in ends)
        for pad in range(min(4, params['issue_w'])):
            name = f'{variant}_{pad}'
            loads = [(2, f'{name}_0', f'movk {name} ls')]
            loads += [(register, f'{name}_{end}', f'movk {name} le {end}')
                      for (_, end), register in zip(ends, LE_REGS)]
            placed_loop_setup(prog, name, 0, f'{name}_{body - 1}', COUNT, loads, pad)
            moves = {at: register for (at, _), register in zip(ends, LE_REGS)}
            for k in range(last + 1):
                prog.label(f'{name}_{k}')
                if k == move:
                    emit(prog, isa.mvc_to('ls0', 2))
                elif k in moves:
                    emit(prog, isa.mvc_to('le0', moves[k]))
                elif k == last and wide:
                    emit(prog, isa.addi(5, 5, 1), isa.nop())
                else:
                    emit(prog, isa.addi(8 + k % 4, 8 + k % 4, 1))
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            wait_loop(prog, 120)
            runs.append((name, move + 3, last))
    finish(prog)
    return moved_rest_case(prog, params, runs, COUNT, SPARE, BEATS, BURST_CYCLES)
