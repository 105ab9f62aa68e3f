from dv.model import isa
from dv.model.tests.common import EXC_VECTOR, program

TOP = isa.BUILDS['small']['itcm_bytes']
HANDLER = EXC_VECTOR['small']


class Layout:
    """One-op packets placed modulo the ITCM size, and the log the model must write."""

    def __init__(self):
        self.program = program()
        self.log = []
        self.index = 0
        self.counted = {}      # address of an ADDI -> the register it counts up
        self.registers = {}

    def place(self, address, op):
        address %= TOP
        self.program.at(address)
        self.program.emit(isa.packet([op]))
        return address

    def counters(self, first, count, register):
        for k in range(count):
            address = self.place(first + 4 * k, isa.addi(register, register, 1))
            self.counted[address] = register

    def run(self, address, words=None):
        address %= TOP
        self.log.append(f'{self.index} @ {address:08x}')
        if words is not None:
            self.log.append(f'{self.index} O {words:08x}')
        register = self.counted.get(address)
        if register is not None:
            self.registers[register] = self.registers.get(register, 0) + 1
            self.log.append(f'{self.index} R {register} {self.registers[register]:08x}')
        self.index += 1

    def fault(self, cause, address):
        self.log.append(f'{self.index} X {cause} {address % TOP:08x}')
        self.index += 1

    def text(self):
        return '\n'.join(self.log)


# SINGLE BODY ACROSS THE TOP
# LOOPI 0 at 0x34 below the top, start 3 words on, count 2. The body of
# packets ADDI r1 runs 10 packets below the top and the rest from 0x0.
def single(packets):
    layout = Layout()
    setup = TOP - 0x34
    start = setup + 12
    layout.place(setup, isa.loopi(0, 3, packets - 1, 2))
    layout.place(setup + 4, isa.nop())
    layout.place(setup + 8, isa.nop())
    layout.counters(start, packets, 1)
    after = layout.place(start + 4 * packets, isa.nop())
    layout.program.label('end', after)
    layout.program.at(HANDLER)
    layout.program.label('handler')
    layout.program.emit(isa.packet([isa.nop()]))

    for address in (setup, setup + 4, setup + 8):
        layout.run(address)
    if packets > 32:
        for k in range(32):
            layout.run(start + 4 * k)
        layout.fault(5, start + 4 * 32)
        layout.run(HANDLER)
        stop = 'handler'
    else:
        for _ in range(2):
            for k in range(packets):
                layout.run(start + 4 * k)
        layout.run(after)
        stop = 'end'
    return dict(name=f'loop_top_{packets}_packets', program=layout.program, stop=stop,
                boot=setup, log=layout.text())


# NESTED BODIES ACROSS THE TOP
# The outer LOOPI 1 (count 2) takes a slot for each of its own ADDI r1
# packets, the inner setup and its pads, and the inner body once. With only
# the outer body across the top, LOOPI 0 sits at 0x0 with its 7-packet body
# above it. With the inner body across the top too, its 12 packets end at 0x0.
def nested(inner_across, slots):
    layout = Layout()
    inner_packets = 12 if inner_across else 7
    if inner_across:
        head, outer_setup = 0, TOP - 0x44
        inner_setup = outer_setup + 12
    else:
        head, outer_setup = 10, TOP - 0x34
        inner_setup = 0
    outer_start = outer_setup + 12
    inner_start = inner_setup + 12
    tail = slots - head - 3 - inner_packets
    tail_start = inner_start + 4 * inner_packets
    outer_end = tail_start + 4 * tail - 4

    layout.place(outer_setup, isa.loopi(1, 3, (outer_end - outer_start) % TOP // 4, 2))
    layout.place(outer_setup + 4, isa.nop())
    layout.place(outer_setup + 8, isa.nop())
    layout.counters(outer_start, head, 1)
    layout.place(inner_setup, isa.loopi(0, 3, inner_packets - 1, 2))
    layout.place(inner_setup + 4, isa.nop())
    layout.place(inner_setup + 8, isa.nop())
    layout.counters(inner_start, inner_packets, 2)
    layout.counters(tail_start, tail, 1)
    after = layout.place(tail_start + 4 * tail, isa.nop())
    layout.program.label('end', after)
    layout.program.at(HANDLER)
    layout.program.label('handler')
    layout.program.emit(isa.packet([isa.nop()]))

    for address in (outer_setup, outer_setup + 4, outer_setup + 8):
        layout.run(address)
    for _ in range(2):
        for k in range(head):
            layout.run(outer_start + 4 * k)
        for address in (inner_setup, inner_setup + 4, inner_setup + 8):
            layout.run(address)
        for _ in range(2):
            for k in range(inner_packets):
                layout.run(inner_start + 4 * k)
        if slots > 32:
            for k in range(tail - 1):
                layout.run(tail_start + 4 * k)
            layout.fault(5, tail_start + 4 * (tail - 1))
            layout.run(HANDLER)
            break
        for k in range(tail):
            layout.run(tail_start + 4 * k)
    else:
        layout.run(after)
    which = 'inner' if inner_across else 'outer'
    return dict(name=f'loop_top_{which}_{slots}_slots', program=layout.program,
                stop='handler' if slots > 32 else 'end', boot=outer_setup, log=layout.text())


def loop_top_cases():
    return [single(33), single(32), nested(False, 33), nested(False, 32), nested(True, 33),
            nested(True, 32)]


# RECORDED WORDS ACROSS THE TOP
# A DMA write in the first pass turns the ADDI r1 at 0x4 into ADDI r1, 100.
# The second pass reaches that packet at its slot, so it runs the recorded
# words.
def recorded_words():
    layout = Layout()
    setup = TOP - 0x1c
    start = setup + 12
    layout.place(setup, isa.loopi(0, 3, 7, 2))
    layout.place(setup + 4, isa.nop())
    layout.place(setup + 8, isa.nop())
    layout.counters(start, 8, 1)
    after = layout.place(start + 32, isa.nop())
    layout.program.label('end', after)

    image = layout.program.image(TOP)

    def word(address):
        return int.from_bytes(image[address:address + 4], 'little')

    patched = isa.packet([isa.addi(1, 1, 100)])[0]
    write_at = 9    # after 0x4 ran in the first pass
    for address in (setup, setup + 4, setup + 8):
        layout.run(address, word(address))
    for _ in range(2):
        for k in range(8):
            address = (start + 4 * k) % TOP
            if layout.index == write_at:
                layout.log.append(f'{layout.index} W 00000004 4')
            layout.run(address, word(address))
    layout.run(after, word(after))
    events = {write_at: [('W', 0x4, patched.to_bytes(4, 'little'))]}
    return dict(name='loop_top_recorded_words', program=layout.program, stop='end', boot=setup,
                log=layout.text(), itcm_events=events)


CASES = [recorded_words]
GROUPS = [loop_top_cases]
