Interface
=========

``sy_dsp`` has one clock, one reset, a 128-bit AXI4 slave for the SoC DMA, a
64-bit AXI4 master for uncached scalar accesses, and a handful of control and
status pins. Everything is synchronous to ``clk_i``. This document gives what
is seen at the ports and in the control registers. The instruction set is in
the ISA document.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small
     - Large
     - Range
   * - ``ISSUE_W``
     - 4
     - 8
     - 4 or 8
   * - ``VLEN``
     - 128
     - 1024
     - power of two, 128 to 1024
   * - ``N_SALU``
     - 1
     - 2
     - 1 or 2
   * - ``VQ_DEPTH``
     - 8
     - 16
     - 8 to 16
   * - ``ITCM_BYTES``
     - 32768
     - 65536
     - power of two, 32 KiB to 64 KiB
   * - ``DTCM_BYTES``
     - 65536
     - 262144
     - power of two, 64 KiB to 256 KiB
   * - ``DTCM_BANKS``
     - 8
     - 16
     - 8 or 16
   * - ``DTCM_BANK_W``
     - 32
     - 128
     - 32, 64 or 128, at most ``VLEN``

Only the small and large builds ship. CI also builds a mid-span configuration
(``ISSUE_W`` 8, ``VLEN`` 512, ``N_SALU`` 2, ``VQ_DEPTH`` 16, 64 KiB ITCM, 128
KiB DTCM in 16 banks of 64 bits).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``boot_addr_i``
     - in
     - 32
     - ITCM byte address of the first packet after reset, 4-byte aligned; sampled while reset ends
   * - ``run_i``
     - in
     - 1
     - high to run, low to request a halt
   * - ``step_i``
     - in
     - 1
     - one-cycle pulse while halted runs one packet
   * - ``irq_i``
     - in
     - 16
     - level-sensitive interrupt requests, synchronized inside
   * - ``nmi_i``
     - in
     - 1
     - level-sensitive non-maskable interrupt, synchronized inside
   * - ``irq_ack_o``
     - out
     - 1
     - one-cycle pulse when an interrupt is taken
   * - ``irq_ack_id_o``
     - out
     - 5
     - id of the interrupt taken: irq number 0 to 15, or 16 for the NMI; valid with ``irq_ack_o``
   * - ``halted_o``
     - out
     - 1
     - the core is halted and quiescent
   * - ``exc_valid_o``
     - out
     - 1
     - one-cycle pulse when an exception is taken
   * - ``exc_cause_o``
     - out
     - 4
     - cause of that exception, held until the next one or the fall of ``rst_ni``; 15 after a double fault
   * - ``s_axi_req_i``, ``s_axi_rsp_o``
     - slave
     - 128-bit data, 6-bit ids
     - AXI4 slave for the DMA (``sy_axi_pkg`` channel structs)
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - master
     - 64-bit data, 4-bit ids
     - AXI4 master for uncached scalar loads and stores

Reset
-----

The fall of ``rst_ni`` quiets the outputs at once, without a clock edge, while
the core registers are cleared through a two-stage synchronizer. We call R the
rising edge of ``clk_i`` at which the core reset takes effect. It is the second
rising edge after ``rst_ni`` falls, or the third when the fall lies in the
setup or resolution window of the first stage before the first edge, so any
bound that counts cycles from the fall must allow three edges. The clock must
run while ``rst_ni`` is low, because without edges only the ports go quiet.

.. list-table::
   :header-rows: 1

   * - Outputs
     - From the fall of ``rst_ni`` until reset ends
   * - slave ``aw_ready``, ``w_ready``, ``ar_ready``, ``b_valid``, ``r_valid``
     - low
   * - master ``aw_valid``, ``w_valid``, ``ar_valid``, ``b_ready``, ``r_ready``
     - low
   * - ``halted_o``, ``irq_ack_o``, ``exc_valid_o``
     - low
   * - ``irq_ack_id_o``, ``exc_cause_o``
     - 0
   * - AXI payload fields (addresses, data, strobes, ids, ``resp``, ``last``)
     - not masked, and they may change while their valid is low

The inputs are not masked. Up to R the slave and the master keep sampling
their handshake inputs against their own internal ready and valid, so a peer
that still drives a valid after the fall can have a beat taken inside the core
that the port never showed as accepted.

Until R the core runs on:

- Packets in EX1 commit in the cycles before R (two, or three in the window)
  with all their effects, and a halted core may resume or step in those
  cycles if ``run_i`` or ``step_i`` asks.
- A TCM write presented to a macro in the cycle that ends at R is performed at
  R, and from R on no TCM macro is enabled. This covers a scalar store whose
  EX2 request is granted before R (a store that commits in the cycle ending
  at R is dropped), the merge cycle of a partial write whose read was at or
  before R-1, vector store beats granted before R and DMA beats already in
  the slave's write buffer.
- A DMA W beat taken after the fall reaches a bank one edge after the beat
  buffer loads, so a beat pushed at the first edge after the fall is written
  at R only when R is the third edge. An AW taken after the fall is never
  written.

At R, reset clears the scalar registers, predicates, control registers and
all control state, and discards everything still in flight. Vector registers,
lane predicates, accumulators and the TCM contents are not reset. A TCM word
keeps its contents unless a write in flight at the fall targets it, and every
beat of a DMA write burst whose AW the slave has accepted counts as in
flight. When the peer's own reset drops ``w_valid`` between edges, the beat
sampled at that edge can be written at the next address of that burst with
mixed data or strobes, or as a copy of the previous beat.

``rst_ni`` must stay low across at least two rising edges, which gives a core
reset of at least one cycle. A shorter pulse gives a whole one-cycle reset or
none, never a partial one, because both stages are clocked. The core leaves
reset at the second rising edge of ``clk_i`` after ``rst_ni`` rises (the
third inside the window of the first stage), and the outputs are released at
the same edge. ``aw_ready``, ``w_ready`` and ``ar_ready`` are high in the
first cycle after reset ends, and ``exc_cause_o`` is 0 out of reset.

With ``rst_ni`` low at power-on the registers reach reset by the second
rising edge. Until then they hold random values (X in a 4-state simulator)
and the core is clocked, so the TCM requests at the first two edges are
random. The outputs are quiet from power-on, or from the first edge in a
simulator where ``rst_ni`` has no falling edge. A back-door preload of the
TCMs must come after the core's reset edge.

``run_i``, ``step_i`` and ``boot_addr_i`` reach the commit and redirect logic
through gates (``run_i`` feeds the interrupt and halt decisions directly), so
they must be driven from flops on ``clk_i``, also when ``rst_ni`` falls. A
``run_i`` that drops between edges together with ``rst_ni`` can move a commit
decision inside a cycle before R.

The core has one reset domain, and both AXI peers must be reset together with
it, or ``rst_ni`` may be asserted only while both ports are idle (no burst or
access outstanding, and no valid presented by the core's master in the cycle
in which ``rst_ni`` falls). A peer that is reset with the core must drop its
valids no earlier than ``rst_ni`` falls at the core. Otherwise one side can
take a handshake that the other does not see, and a response that belongs to
a transfer from before the reset would be taken for a new one. The master
asserts that no R or B beat arrives without an outstanding request.

Run, halt and step
------------------

Out of reset the core starts at ``boot_addr_i`` if ``run_i`` is high, and
otherwise waits halted with that address as its PC. With ``run_i`` low,
``halted_o`` rises within 3 cycles after the core leaves reset. ``run_i`` low
requests a halt at the next packet boundary where an interrupt could be taken.
The packet in EX1 is discarded and becomes the PC, and ``halted_o`` rises once
the scalar pipe is quiescent, the vector queue is empty and the vector pipes
are idle. ``run_i`` high again resumes at the PC, and ``halted_o`` falls within
3 cycles after ``run_i`` rises on a halted core. A ``step_i`` pulse while
halted runs one packet, or a branch packet with its three delay packets, and
halts again. A RETE that re-arms a branch also runs the EBD packets that it
owes, since they are delay packets too. A step takes no interrupt, and one
that is pending is taken once the core runs.
A halt, after a step or on ``run_i`` low, is taken only at a boundary where an
interrupt could be taken, so the empty EX1 cycle after a taken BR's third
delay packet (Architecture, Commit) is never a stop point.

Interrupts
----------

``irq_i`` and ``nmi_i`` pass a two-stage synchronizer. An irq is pending while
its level is high and its IER bit is set, and is taken when GIE is set. The NMI
is taken whenever the NMI-active bit is clear. Priority is NMI, then irq 0 to
15. An interrupt is taken at the boundary before the packet in EX1 when that
packet is not a delay packet of a branch and has no AXI access in flight.
``irq_ack_o`` pulses in the cycle after the take, from a register. The handler's first packet is at
``ISTP + entry * ISSUE_W * 4``, with entry 0 for the NMI and entry ``n+1`` for
irq ``n``. A source must hold its level until the handler has cleared it at
the device, because the core keeps no latch of it.

Interrupt entry takes at most 16 cycles from the pin to the handler's first
packet in EX1. An AXI master access that goes out before the take adds its own
duration to the 16 cycles.

Exceptions
----------

An exception pulses ``exc_valid_o`` with ``exc_cause_o`` in the cycle after
it is taken (both come from registers), discards the faulting packet, and jumps to entry 17 of the vector
table. The causes are listed in the ISA document. A double fault halts the core
with ``exc_cause_o`` at 15 and ``halted_o`` high. It stays halted until
``run_i`` goes low and high again, and it then resumes at the packet that
faulted, with ECAUSE at 15. A ``step_i`` pulse during a double-fault halt runs
the faulting packet as any step does.

Control registers
-----------------

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Access
     - Contents
     - Reset
   * - 0
     - CSR
     - RW
     - bit 0 GIE, 1 PGIE (irq), 2 NPGIE (NMI), 3 EPGIE (exception), 4 NMI active, 5 exception active; other bits read 0
     - 0
   * - 1
     - IER
     - RW
     - interrupt enables, bit ``n`` for irq ``n``; bits 31:16 read 0
     - 0
   * - 2
     - IFR
     - R
     - synchronized irq levels
     - 0
   * - 3
     - ISTP
     - RW
     - vector table base, bits below the fetch-line size read 0
     - 0
   * - 4
     - IRP
     - RW
     - irq return address
     - 0
   * - 5
     - NRP
     - RW
     - NMI return address
     - 0
   * - 6
     - EPC
     - RW
     - exception return address (the faulting packet)
     - 0
   * - 7
     - ECAUSE
     - RW
     - cause of the last exception in bits 3:0; other bits read 0
     - 0
   * - 8
     - EADDR
     - RW
     - data address of the last misaligned access or bus error, else 0
     - 0
   * - 9, 10, 11
     - LC0, LS0, LE0
     - RW
     - LOOP0 count, start address, end packet address
     - 0
   * - 12, 13, 14
     - LC1, LS1, LE1
     - RW
     - LOOP1 count, start address, end packet address
     - 0
   * - 15
     - PRED
     - RW
     - predicates ``p0`` to ``p7`` in bits 7:0; other bits read 0
     - 0
   * - 16
     - CYCLO
     - R
     - cycle counter bits 31:0; a read latches bits 63:32 into CYCHI
     - 0
   * - 17
     - CYCHI
     - R
     - cycle counter bits 63:32 as latched by the last CYCLO read
     - 0
   * - 18
     - EBT
     - RW
     - target of a branch pending at exception entry
     - 0
   * - 19
     - EBD
     - RW
     - delay packets still owed to that branch, in bits 1:0; other bits read 0
     - 0

Other numbers are undefined. Accessing them, or writing IFR, CYCLO or CYCHI,
raises the illegal-packet exception. Registers with no read-0 bits hold all 32
bits as written. A setup writes LS and LE modulo ``ITCM_BYTES``, and a MVC to
LS or LE must write an address below ``ITCM_BYTES`` (the reference model flags
others).

AXI slave (DMA port)
--------------------

.. list-table::
   :header-rows: 1

   * - Address range
     - Target
   * - ``0x0000_0000`` to ``DTCM_BYTES - 1``
     - DTCM
   * - ``0x0010_0000`` to ``0x0010_0000 + ITCM_BYTES - 1``
     - ITCM
   * - anything else
     - DECERR

The slave is a full AXI4 slave with INCR, WRAP and FIXED bursts of up to 256
beats, narrow transfers, write strobes and 6-bit ids. Reads and writes run in
parallel, each at up to one beat per cycle. Responses return in request order
on each channel, whatever their ids. Exclusive accesses are not supported and
complete as normal accesses with OKAY. A burst that leaves its window gets
DECERR for the beats outside it; their write data is dropped and their read
data is zero. Protection and cache attributes are ignored.

The DMA asks for a DTCM bank only when it can take the data, so backpressure on
R never holds a bank. On a bank that the core also wants, the DMA is granted
within 4 cycles.

AXI master (scalar port)
------------------------

A scalar load or store whose address is not below ``DTCM_BYTES`` goes to the
master as a single beat. One access is outstanding at a time.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``id``
     - 0
   * - ``len``
     - 0 (one beat)
   * - ``size``
     - the access size (1, 2 or 4 bytes)
   * - ``burst``
     - INCR
   * - ``lock``
     - 0
   * - ``cache``
     - ``0000`` (device, non-bufferable)
   * - ``prot``
     - ``000``
   * - ``addr``
     - the byte address of the access
   * - ``wdata``, ``wstrb``
     - the store data in the byte lanes of the 64-bit bus selected by ``addr[2:0]``

The request goes out only in the cycle in which its packet could otherwise
commit, and from then on the packet cannot be pre-empted: it commits when R or
B returns OKAY or EXOKAY, or raises the bus-error exception on SLVERR or
DECERR, with the address in EADDR. A peripheral therefore sees each access
exactly once.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - DMA and core to the same DTCM bytes
     - order free; each access is atomic per bank word
   * - DMA and core on one DTCM bank
     - the scalar side beats the vector side, and core and DMA alternate; the DMA waits at most 4 cycles and a scalar access at most 3. A vector bank beat waits at most 3 cycles after the last cycle in which a scalar request asked for one of its banks, and has no bound while such requests go on
   * - scalar and vector accesses to overlapping bytes with no SYNC with ``m`` between them
     - order free (the reference model flags the program)
   * - two stores of one packet to overlapping bytes
     - order free (flagged)
   * - elements of one VSTS to overlapping bytes
     - order free (flagged)
   * - a load and a store of one packet to overlapping bytes
     - the load sees memory as before the packet
   * - slave read and write channels to the same address
     - order free; a read that starts after the write response sees the write
   * - DMA write to ITCM words that fetch already holds
     - fetch does not follow the write. A packet that a pass reaches at the loop-buffer slot where it was recorded runs its old words while a live loop covers it (from LS to LE). A line in the fetch buffer, or a released slot read at a loop exit, runs its old words until the next redirect (taken branch, return, interrupt or exception entry, leaving a halt). Any other packet runs the new words. Each 128-bit ITCM word is old or new on its own. The write never releases the loop buffer and never delays a back-edge
   * - DMA write to ITCM words, then code run from them
     - the new words run once every loop over them has fallen through or had its count written to 0 and a redirect has followed the write response
   * - DMA write to the vector line of an interrupt that is already prioritized
     - every packet of the vector line, up to the first redirect after entry, runs the old or the new words of each 128-bit word (order free), and entry is not delayed. A write whose response arrived before the interrupt was enabled is always seen
   * - DMA and fetch on one ITCM bank
     - they alternate; the DMA is proved to wait at most 2 cycles and a fetch at most 3
   * - interrupt and exception in the same cycle
     - the exception is taken; the interrupt stays pending
   * - NMI and irq in the same cycle
     - the NMI is taken
