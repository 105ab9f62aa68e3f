import numpy as np

from dv.model import isa

# MEMORY MAP
# Every kernel keeps its data in the lower half of the DTCM, so the upper half
# is free for DMA background traffic.
TAPS_BASE = 0x0000
INPUT_BASE = 0x1000
OUTPUT_BASE = 0x4000

MAC_MAJORS = {0, 1, 2, 3, 4}  # VMAC, VMACS, VMACB, VDOT8, VCMUL
BRANCH_DELAY = 3


def build_params(build):
    """Parameters of a named build, or the dict itself."""
    if isinstance(build, str):
        return dict(isa.BUILDS[build])
    return dict(build)


def vreg_mask(*registers):
    mask = 0
    for register in registers:
        mask |= 1 << register
    return mask


def sat16(values):
    return np.clip(values, -32768, 32767).astype(np.int16)


def round_shift(values, shift):
    """Arithmetic right shift with half-up rounding, on int64."""
    values = np.asarray(values, dtype=np.int64)
    return (values + (1 << (shift - 1))) >> shift


class Kernel:
    """A kernel program with its data, marker addresses and expected results."""

    def __init__(self, name, params, program):
        self.name = name
        self.params = params
        self.program = program
        self.start_label = 'outer'  # first kernel packet
        self.end_label = 'kend'     # closing SYNC packet, also the stop packet
        self.results = []      # (label, address, expected numpy array)
        self.dma_region = (params['dtcm_bytes'] // 2, params['dtcm_bytes'] // 2)

    @property
    def kstart_pc(self):
        return self.program.labels[self.start_label]

    @property
    def kend_pc(self):
        return self.program.labels[self.end_label]

    def itcm_image(self):
        return self.program.image(self.params['itcm_bytes'])

    def dtcm_image(self):
        return self.program.dtcm_image(self.params['dtcm_bytes'])

    def expect(self, label, address, values):
        values = np.asarray(values)
        if address + values.nbytes > self.dma_region[0]:
            raise ValueError(f'{label} overlaps the DMA region')
        self.results.append((label, address, values))

    def check(self, dtcm):
        """Compares the result regions of a final DTCM image, returns error lines."""
        errors = []
        for label, address, expected in self.results:
            raw = bytes(dtcm[address:address + expected.nbytes])
            got = np.frombuffer(raw, dtype=expected.dtype.newbyteorder('<'))
            if len(got) != len(expected):
                errors.append(f'{label}: DTCM image too short')
                continue
            bad = np.flatnonzero(got != expected)
            if len(bad):
                first = bad[0]
                errors.append(f'{label}: {len(bad)} of {len(expected)} differ, first at '
                              f'[{first}] (address {address + first * expected.itemsize:#x}): '
                              f'got {got[first]}, expected {expected[first]}')
        return errors


# PACKET ACCOUNTING
def packet_ops(words, pc):
    """Op words of the packet at pc, from a {address: word} map."""
    ops = []
    while True:
        word = words.get(pc, 0)
        ops.append(word)
        if not word & isa.PAR_BIT:
            return ops
        pc += 4


def is_mac(word):
    cls = (word >> 22) & 7
    major = (word >> 19) & 7
    return cls == isa.CLS_VMAC and major in MAC_MAJORS


def committed_pcs(log_lines):
    """Packet addresses in commit order, from the header lines of a write log."""
    pcs = []
    for line in log_lines:
        fields = line.split()
        if len(fields) >= 3 and fields[1] == '@':
            pcs.append(int(fields[2], 16))
    return pcs


def mac_share(kernel, log_lines):
    """(MAC-issuing packets, kernel packets) between the markers, both inclusive."""
    words = kernel.program.words()
    pcs = committed_pcs(log_lines)
    start = pcs.index(kernel.kstart_pc)
    end = pcs.index(kernel.kend_pc, start)
    span = pcs[start:end + 1]
    macs = sum(1 for pc in span if any(is_mac(word) for word in packet_ops(words, pc)))
    return macs, len(span)


def emit_tail(program):
    """Parks the core after the kernel in a branch-to-self loop."""
    program.label('park')
    program.emit(isa.packet([isa.b('park')]))
    for _ in range(BRANCH_DELAY):
        program.emit(isa.packet([isa.nop()]))
