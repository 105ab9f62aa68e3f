from dv.model import isa
from dv.tests.common import Case, const, emit, finish, nops, pattern, program

LOADS = 0x2000 + 12
PASSES = 100

# The DMA streams a beat a cycle with strobes on bytes 0 and 12 only, so every
# beat is a partial write of one or two banks and leaves a merge cycle behind.
# The unaligned loads span banks that those beats reach in turn.
STROBES = 0x1001


# A run on the large build is three times as long as on the small one because
# the testbench loads the images and reads the whole DTCM back through the DMA
# port, one beat a cycle. The program itself takes 1,100 to 1,300 cycles on
# every build.
def build(params):
    prog = program(params)
    vbytes = params['vlen'] // 8
    prog.data(LOADS, pattern(vbytes, 5))
    const(prog, 10, LOADS)

    emit(prog, isa.loopi(0, 'body', 'body_end', PASSES))
    nops(prog, 2)
    prog.label('body')
    for index in range(4):
        emit(prog, isa.vld(1 + index, 10, 0))
    prog.label('body_end')
    emit(prog, isa.sync(0, m=True))
    finish(prog)
    return Case(prog, traffic=(0x8000, 0x800),
                plusargs=['+bg_beat_every=1', f'+bg_strb={STROBES:x}'])
