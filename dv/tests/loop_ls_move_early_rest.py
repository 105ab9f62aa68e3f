from dv.model import isa
from dv.tests.common import emit, finish, moved_rest_case, placed_loop_setup, program, wait_loop
COUNT = 20
BODY = 12          # packets between the setup's start and end
LATER = 4          # packets that the move to LE adds after the old end
SPARE = 0x600      # lines whose first words the DMA rewrites, never run
BEATS = 16         # word beats of each FIXED burst
BURST_CYCLES = 40  # about how long a burst of word beats takes to the ITCM

# (name, packet of the move to LS, packet of the move to LE or None, two-op end packet)
VARIANTS = (
    ('cross', 4, None, True),
    ('later_end', 0, 7, False),
)


def build(params):
    prog = program(params)
    runs = []

    # Each loop moves LS0 to its own value in every pass, so F0 is steered to
    # the rest line at the first rest packet of the first pass while it holds
    # the end lines. In cross the move is 7 packets before a two-op end packet
    # that reaches into the next line. In later_end a move to LE0 in the first
    # pass adds four packets after the old end, which lie in the line after
    # the old end line. The DMA holds the bank of the first rest packet.
    for variant, move, end_move, wide in VARIANTS:
        last = BODY - 1 + (LATER if end_move is not None else 0)
        for pad in range(min(4, params['issue_w'])):
            name = f'{variant}_{pad}'
            loads = [(2, f'{name}_0', f'movk {name} ls'), (4, f'{name}_{last}', f'movk {name} le')]
            placed_loop_setup(prog, name, 0, f'{name}_{BODY - 1}', COUNT, loads, pad)
            for k in range(last + 1):
                prog.label(f'{name}_{k}')
                if k == move:
                    emit(prog, isa.mvc_to('ls0', 2))
                elif k == end_move:
                    emit(prog, isa.mvc_to('le0', 4))
                elif k == BODY - 1 and wide:
                    emit(prog, isa.addi(5, 5, 1), isa.nop())
                else:
                    emit(prog, isa.addi(5 + k % 4, 5 + k % 4, 1))
            prog.label(f'{name}_exit')
            emit(prog, isa.nop())
            wait_loop(prog, 120)
            runs.append((name, move + 3, last))
    finish(prog)
    return moved_rest_case(prog, params, runs, COUNT, SPARE, BEATS, BURST_CYCLES)
