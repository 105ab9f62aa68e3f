import random

from dv.gen import gen
from dv.model import isa
from dv.tests.common import EXC_ENTRY, Case, emit, itcm_rewrite_arg, line_bytes, loop_pairs, nops, \
    zero_backedge_arg

PREAMBLE = 0xC00
HANDLER = 0x800
AXI_ERROR = (gen.AXI_BASE, 0x40, 2)  # SLVERR on the lowest AXI words the generator uses
AXI_SHIFT = 128
TRAFFIC = (0x8000, 0x1000)           # DTCM bytes that no generated program touches
REWRITES = 8


def build(params, seed=1):
    prog = gen.generate(params, seed)
    rng = random.Random(seed * 7919 + 17)
    line = line_bytes(params)
    body = sorted(address for address in prog.packets if address >= gen.BOOT)

    # VECTOR TABLE AND HANDLERS
    # Interrupt handlers return at once, so the interrupted program must
    # end with the same results. The exception handler moves the AXI
    # pointer past the error window, so the retried access completes.
    for entry, ret in [(0, isa.retn)] + [(n + 1, isa.reti) for n in range(16)]:
        prog.at(entry * line)
        emit(prog, ret())
        nops(prog, 3)
    prog.at(EXC_ENTRY * line)
    emit(prog, isa.b('mix_exception'))
    nops(prog, 3)
    prog.at(HANDLER)
    prog.label('mix_exception')
    emit(prog, isa.addi(gen.AXI_PTR, gen.AXI_PTR, AXI_SHIFT))
    emit(prog, isa.rete())
    nops(prog, 3)

    # PREAMBLE
    prog.label('mix_program', gen.BOOT)
    prog.at(PREAMBLE)
    prog.label('mix_boot')
    emit(prog, isa.movk(1, 0xFFFF))
    emit(prog, isa.mvc_to('ier', 1))
    emit(prog, isa.movk(1, 1))
    emit(prog, isa.mvc_to('csr', 1))
    emit(prog, isa.b('mix_program'))
    nops(prog, 3)

    # The DMA rewrites program lines with their own words from random
    # commits, into live loops, fetch-buffer lines and the loop buffer alike.
    # The back-edges are timed where neither the end nor the start packet
    # can hold EX1 by itself, which memory, vector, SYNC and branch ops can.
    rewrites = [(rng.choice(body), 1, rng.choice(body) // line * line, line)
                for _ in range(REWRITES)]
    plusargs = [itcm_rewrite_arg(rewrites), f'+irq_random={rng.choice((1, 2, 4))}',
                '+irq_random_mask=ffff', f'+nmi_random={rng.choice((0, 1))}']
    steady = loop_pairs(prog, params, steady=True)
    if steady:
        plusargs.append(zero_backedge_arg(steady))
    return Case(prog, boot=prog.labels['mix_boot'], interrupts=True, traffic=TRAFFIC,
                axi_error=AXI_ERROR, plusargs=plusargs)
