from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, program

BANK = 6
STRIDED_BASE = 0x8000
STREAM_BASE = 0x7000
RESULTS = 0x3000
PASSES = 4


def build(params):
    prog = program(params)
    depth = params['vq_depth']
    width = params['dtcm_bank_w'] // 8
    row = width * params['dtcm_banks']
    const(prog, 10, STRIDED_BASE + BANK * width)
    const(prog, 11, row)
    const(prog, 12, RESULTS)
    const(prog, 15, STRIDED_BASE + BANK * width + row)
    emit(prog, isa.movk(4, 0x1234))
    for reg in range(1, 9):
        emit(prog, isa.vbcst(reg, 4, 'i16'), isa.addi(4, 4, 0x55))

    # One-bank strided stores and loads fill the queue while the DMA streams
    # into the same bank, then SYNC waits for all of them.
    emit(prog, isa.loopi(0, 'body', 'body_end', PASSES))
    nops(prog, 2)
    prog.label('body')
    emit(prog, isa.vbcst(1, 4, 'i32'), isa.addi(4, 4, 0x3F))
    emit(prog, isa.vbcst(2, 4, 'i16'))
    for k in range(depth + 2):
        source = 1 + k % 2
        emit(prog, isa.vlds(3 + k % 6, 10, 11, 2), isa.vsts(source, 10, 11, 2))
    prog.label('sync')
    emit(prog, isa.sync(0x1FE, m=True))
    emit(prog, isa.ld(1, 10, 0))
    emit(prog, isa.ld(2, 15, 0))
    emit(prog, isa.vext(3, 8, 4, 2))
    emit(prog, isa.vext(5, 3, 0, 1))
    emit(prog, isa.st(1, 12, 1, pi=True))
    emit(prog, isa.st(2, 12, 1, pi=True))
    emit(prog, isa.st(3, 12, 1, pi=True))
    emit(prog, isa.st(5, 12, 1, pi=True))
    prog.label('body_end')
    emit(prog, isa.sync(0, m=True))
    finish(prog)
    stream = f'+dma_stream={STREAM_BASE + BANK * width:x}:0:16'
    return Case(prog, plusargs=[stream])
