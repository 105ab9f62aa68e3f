Verification
============

We check the RTL at the top level against a transaction-level reference model
and against independent NumPy and SciPy computations of each kernel. The model
and the tests are written from the ISA and interface documents only, without
reading the RTL, and where the two disagree the specification decides which is
fixed. A few hard units also have testbenches of their own.

Parts
-----

.. list-table::
   :header-rows: 1

   * - Part
     - Location
     - Job
   * - Reference model
     - ``dv/model/sy_model.py``
     - executes the ITCM and DTCM images packet by packet, writes the write log and flags every rule violation
   * - Encoding helpers
     - ``dv/model/isa.py``
     - op encoders, packet builder and image builder shared by tests, kernels and the generator
   * - Testbench
     - ``dv/tb/``
     - AXI4 master on the DMA port, AXI4 slave memory with random latency and error injection on the master port, interrupt driver, commit monitor, port and macro input checks
   * - Runner
     - ``dv/run_tests.py``
     - builds each program, runs the simulator and the model, compares the logs and the final DTCM, and runs each test's own checks
   * - Directed tests and kernels
     - ``dv/tests/``, ``dv/kernels/``
     - one program per feature group, plus the benchmark kernels
   * - Random generator
     - ``dv/gen/``
     - legal, flag-free random programs on fixed seeds
   * - Unit testbenches
     - ``dv/unit/``
     - decode legality, DTCM arbitration, vector queue, RAM wrapper, VALU against the model's vector functions

A test passes when the simulation ends without an assertion failure or
timeout, the model reports no flag but those the test names, the two write
logs are equal, the final DTCM equals the model's outside the
background-traffic window, and the test's own checks hold. The testbench's cycle watchdog (``+max_cycles``) fails a run
that hangs.

Write log
---------

The commit monitor and the model both write the log below, one line per write,
in commit order. ``n`` is the index of the packet in commit order from 0. A
packet that raises an exception also takes an index and commits nothing. Hex is
lower case and fixed width.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``n W addr bytes``
     - DMA write to ``bytes`` ITCM bytes from ``addr``, whose response came in the commit cycle of packet ``n - 1`` or later and before packet ``n`` committed
   * - ``n H halt``, ``n H run``, ``n H step``
     - ``halted_o`` rose before packet ``n``, or ``run_i`` or ``step_i`` was first sampled high after that halt
   * - ``n I id retpc``
     - interrupt taken before packet ``n`` (id 0 to 15, or 16 for the NMI)
   * - ``n X cause pc``
     - exception raised by the packet at ``pc`` (decimal cause)
   * - ``n @ pc``
     - header of a committed packet
   * - ``n O op ...``
     - the op words the packet ran, from the trace
   * - ``n R idx value``
     - scalar register write
   * - ``n P idx bit``
     - predicate write
   * - ``n C idx value``
     - MVC write to a control register, with the source value
   * - ``n V idx hex``
     - vector register write, most significant digit first
   * - ``n L idx hex``
     - lane-predicate write
   * - ``n A idx hex``
     - accumulator write, lane 0 least significant
   * - ``n M addr byte``
     - one DTCM byte written by the core

Inside a packet the header comes first, then the O line, then R, P, C, V, L
and A lines by index, then M lines by address. The W and H lines of a packet
come before its I lines and its header, in the order they happened, and a
write whose response came at the edge where a halt ended comes first. Writes
belong to the packet that issued them, whatever their latency, and a vector
op's writes belong to the scalar packet that forwarded it. Writes whose guard failed are not logged, and the DMA's
writes are not logged. An MVC to PRED logs C 15 and a P line for every
predicate. The model replays the interrupt entries of the testbench's log at
the same packet boundaries, so handler packets are checked too. It keeps no
cycle count, so a MVC from CYCLO or CYCHI takes the value of that packet's R
line in the testbench's log.

ITCM writes
~~~~~~~~~~~

The testbench loads the image, with the words of ``+itcm_old`` in place of
the image's where a test asks for them, and every later DMA write into the
ITCM puts the image's own bytes back. The commit monitor logs each such write
at its OKAY response (a W line), and the op words of every committed packet
from ``trc_commit_ops`` (an O line). The model starts from the loaded words,
applies each write before the packet of its W line, and keeps every version
of each 128-bit ITCM word.

For each packet the model works out the words that the instruction set
allows. A packet reached at the loop-buffer slot where it was recorded,
while a live loop covers it, must run its recorded words. Any other packet
may run, per 128-bit word, a version that was current at some point after
the last redirect, which is the version after every write that responded
before the redirect's packet committed, or a later one. A later one includes
the words of a write whose W line comes up to 64 packets after the packet,
because the data of a burst reaches the ITCM before its response. For the
vector line after an interrupt entry the point is where that interrupt was
last enabled, until the next redirect. When the logged words are allowed, the
model runs them, and otherwise it runs the words it expects and logs those, so the
compare fails at that packet's O line. Packets that raise an exception carry
no words on the trace and run the words the model expects. The model takes
the end of a halt (an H line with ``run`` or ``step``) as a redirect after
every write logged before it.

The model counts loop-buffer slots in execution order as the instruction set
describes, including the start slot of an inner loop inside a live outer
body, passes that record nothing after a return into a live body or a move
to LS, and the single pass of a count of 0.
``loop_overflow_priority`` puts each other fault beside an ADDI in the packet
that takes the 33rd slot, and every one but the bus error must be raised in
place of the loop overflow, with no AXI access made.
``loop_overflow_holds`` gives that packet a B, BR or SYNC behind a queue full
of strided loads, or vector ops there, each with and without an irq that must
wait for the exception and be taken after RETE, and adds a misaligned uncached
load, a misaligned load whose guard fails, the first delay packet of a taken
branch and a double fault in the handler.
``loop_overflow_top`` places a 33-packet body with its setup 0x94, 0x84 and
0x34 bytes below the top of the ITCM, so that the last two bodies cross the
top, and each must raise the loop overflow at its 33rd packet in the first
pass.
``loop_itcm_top`` runs loops whose bodies cross the top of the ITCM, alone and
inside an outer loop, and reads LS and LE back reduced modulo ``ITCM_BYTES``.

The testbench cannot see when fetch reads a line, so the tests sweep the
write instead. ``itcm_torn_packet`` starts a write of the lines that hold
4-op packets across every 128-bit word boundary of a region, and of the
vector line that holds a B and its delay packets, from each commit in a
range around the fetch of those lines. A region is reached by fall-through
or by a taken B, and every sweep must run from regions that ran only old
words to regions that ran only new ones. ``halt_patch`` rewrites the code
through the DMA port while the core is halted (``+halt_at`` with an address
and a size), inside and outside a loop, and then resumes or steps.

Five tests check the words that run where the loop buffer must not stand in
for fetch. In each the DMA rewrites a packet after a pass has run it, and a
redirect follows the response before the pass that reads it again.
``loop_ls_move_new_words`` moves LS0 to its own value in p4 of passes 25 to
40 of a 12-packet loop of 40 passes and takes an irq after the write of p8.
Every pass from 25 on must add the new step, which the test reads from the
stores of p0 on the AXI master. ``loop_ls_move_inflight_words`` moves LS0
only in the first pass, so the next pass must fetch the packets after the
move. ``loop_unrecorded_inner_words`` sets up an inner loop in an outer pass
that records nothing, after a move of the outer LS or an irq return, with a
taken branch in every inner pass. ``loop_unrecorded_inner_edges`` rewrites
the first and the last packet of a 16-packet inner loop, in two lines, from
the handler of an irq that returns into the head of an outer pass, and times
every inner back-edge of that pass as well. ``loop_flush_capture_words`` takes
an irq at the target of a branch that skips p6, and the discarded target must
not replace p6 in its slot. When one fails, it prints the words that each
rewritten packet ran in every pass, as run and as the model expects them.

We time every back-edge of the tests around ITCM writes at zero cycles
through the writes. The exit after an earlier LE is not timed once a branch
has landed since the move (``loop_exit_dma_redirect``), because it then reads
the ITCM. ``random_mix`` times the back-edges whose end and start
packets hold no memory, vector, SYNC or branch op, because those can hold
EX1 for reasons of their own. ``loop_ls_move_every`` times every pass of a
12-packet loop that moves LS0 to its own value 7 packets before the end in
every pass, from the CYCLO value stored in each pass, with and without DMA
writes of other ITCM lines. The tests of such moves below take every pass
from the commit trace, which must show no bubble between two packets of the
loop and a zero-cycle back-edge. ``loop_ls_move_nested`` moves LS1 in the
first packet of every pass of an outer LOOP1 and sets up an inner LOOPI 0
after the move, in the tail or in the first packet the pass no longer
records. ``loop_ls_le_move`` moves LS0 in p4 and LE0 in p8 of a 12-packet
body in every pass, and also LE0 in p0 before LS0. ``loop_ls_move_halt``
halts in the tail after the move, has the DMA write the first tail line while
halted and the next one two passes later, and lands a branch in the head of
a later pass, after which the model must see the second line run its new
words. ``loop_ls_move_overflow`` moves LS0 in p29, p30 or p31 of a
40-packet body, where no pass may raise loop overflow and the register writes
must match the model. ``loop_ls_move_exit_branch`` leaves the moving loop by
a guarded branch in p10 that is taken only in the last pass.
``loop_ls_move_top`` places the moving loop across the top of the ITCM, with
p0 to p7 below the top and p8 to p11 from address 0, and needs at least seven
back-edges.

Three tests time every pass from its CYCLO stamp against the packets it
runs, and the last pass up to the packet after the loop from the commit
trace. ``loop_body_top`` sets up a 12-packet LOOP0 of 40 passes 0x38, 0x24
and 0x0c bytes below the top of the ITCM, so the body crosses the top in the
first two placements and starts at address 0 in the third. The placements
overlap, so the first runs from loaded words and the DMA writes the words of
each later one during a halt before it, and every pass must take 12 cycles.
``loop_ls_move_inner`` runs the 12-packet body of ``loop_ls_move_every`` as a
LOOP0 of 30 passes inside a LOOPI 1 of 3 passes. Every inner pass must take
12 cycles, and the step from the last inner pass of an outer pass to the
first of the next 18 cycles (the three tail packets, the setup and its two
pads). ``loop_ls_move_outer_inner`` moves LS1 in the first packet of a LOOPI
1 of 40 passes and runs a 4-packet LOOPI 0 after the move, twice in a
25-packet body and six times in a 12-packet body, so every outer pass must
take 29 or 32 cycles. The last two tests place the LOOP1 setup at every word
of its fetch line, because the lost cycles depend on it.

``loop_move_nested_pass`` stamps the outer passes of the sweep case
``L1_b28_c6_in0_s2_b18_c4_m4_im9_dma2`` with CYCLO in q0 and q1. A LOOPI 1
of 6 passes over 28 packets moves LS1 to its own value in q4 and holds a
LOOPI 0 of 4 passes over 18 packets, which moves LS0 to its own value in
its tenth packet. The LOOP1 setup is placed at words 0 to 3 of its line,
without DMA and under FIXED bursts of 16 word beats to a spare line in
either ITCM bank. Every outer pass after the first must take 82 cycles, the
last one up to the packet after the loop.

Ten more tests place moves to LS where a pass runs from fetch and time
every step from the commit trace, between two packets in address order,
across a back-edge and out of the loop, at zero cycles. Most also stamp
their passes with CYCLO. ``loop_ls_move_inner_overflow`` moves LS1 in p25 of
a 46-packet LOOP1 body and then sets up an 8-packet LOOPI 0 of 3 passes, so
the pass runs far past the 32nd slot, and no pass may raise loop overflow.
``loop_ls_move_both`` moves LS in every pass of both loops, LS1 in the first
outer packet and LS0 7 packets before the inner end, with the two end
packets apart, on one packet and in one line, with and without DMA writes
of spare ITCM lines. ``loop_ls_move_lc_exit`` ends a moving loop early by a
guarded move of 1 to LC0 3 packets before its end, or moves LE0 2 packets
on from the same place, and the exit must take no cycle.
``loop_ls_move_branch_out`` leaves a moving loop by a taken branch while
LC0 is still far above 1, and the 40 packets at the target must run one a
cycle. ``loop_ls_move_alternate`` moves LS1 in o2 of every other pass of a
24-packet body that sets up a LOOPI 0 in o10, and every outer pass must take
36 cycles. ``loop_ls_move_first_dma`` moves LS0 in p0 or p1 of a 12-packet
body while FIXED DMA bursts hold the ITCM bank of the first packet after the
head, and takes an irq three times in each run, so the first back-edge after
the first move and after each return is timed under the wait.
``loop_ls_move_early_rest`` holds the same bank under a 12-packet body that
moves LS0 in every pass, once 7 packets before a two-op end packet that
reaches into the next line and once in p0 with a move of LE0 in p7 to 4
packets past the old end, so the pass still reads the line after the old end
line after F0 has gone back for the rest line. ``loop_le_move_rest`` moves LE0
after that steer under the same writes, once to a two-op end packet 4 packets
past the old end, which reaches into the next line at some placements, and once
in each of two packets of a pass, first 4 packets past the old end and then 8
more, past the lines that F0 kept in front of the rest line.
``loop_ls_move_slot31`` moves LS0 in the 31st or 32nd packet of a 40-packet
body, unguarded or guarded, and every pass must take 40 cycles. When the
guard fails in one pass, the model decides that its 33rd packet raises loop
overflow. ``loop_ls_move_halt_rest`` halts before p7, p8 or p9 of a pass that
moved LS0 in p4 and resumes at once or after two steps, and every later
back-edge must take no cycle.

Three tests place moves and returns in bodies that cross the top of the ITCM.
They time every step from the commit trace, between two packets of a body in
address order, across a back-edge and out of the loop, at zero cycles, and do
not time the landing of a taken branch. The first two run their first case
from loaded words and have the DMA write the words of the others during a
halt. ``loop_le_move_top`` moves LE to an earlier packet while the body is held
in the loop buffer, with the new end below the top and the end of the earlier
pass above it. This is done in the inner loop of a nested pair whose outer
body alone crosses the top, and in a single body that the move makes linear.
A branch taken only in the first pass leaves other packets in the slots after
the new end, so the packets after the exit come from fetch. A third case moves
LE of a linear body past the top. ``loop_ls_move_wrap`` moves LS0 from below
the top to address 0, 14 packets before the end, and from address 0 to below
the top, 8 packets before the end, where a variant branches from the rest of
that pass to 0x400 and back. ``loop_return_top`` takes an irq that returns to
the start packet of a body across the top and to packets on both sides of the
top, and checks with the log that each return lands on its packet. It
then runs a LOOPI set up 0x10 bytes below the top, whose linear body starts
at address 0 and whose words the DMA writes over the first loop during a
halt, and takes an irq that returns 0x08 below the top, ahead of the body.
Every back-edge after that return must take no cycle.

``loop_move_sweep`` draws single loops and nested
pairs of LOOP0 and LOOP1 from a fixed seed, with bodies of 4 to 30 packets,
counts of 2 to 6 and moves to LS at every legal distance in the inner loop,
the outer loop or both, about half of them under FIXED DMA writes to a spare
ITCM word. One nested pair crosses the top of the ITCM, with address 0 in
its inner body on the small build, in its outer tail on the large build and
before its inner setup on the mid-span build. Every back-edge and loop exit
is timed at zero cycles, and the slow ones of each case are listed in
``sweep.txt`` in the run's folder.

Returns and interrupt entry after a re-arm
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``return_timing`` times RETI, RETN and RETE as the architecture's Commit
section gives them. Each return runs in straight-line code with three one-op
delay packets, and its target lies far away, forward or backward, at every op
offset of its line and one op or a whole line wide. The delay packets must
commit in the three cycles after the return and the target 4 cycles after
it. The test also raises a write collision at every op offset of a line
outside any shadow, and the RETE of the handler must bring the faulting
packet back with EBD 0 and the same timing. ``return_rearm_timing`` raises the
collision in delay packet 1, 2 or 3 of a taken B or BR instead. The faulting
packet must come back 4 cycles after the RETE, followed by the delay packets
still owed and then the branch target, and the handler must log EBD 3, 2 or
1 with the target in EBT.

``irq_rearm_latency`` faults the first delay packet of a B, so that RETE
re-arms it with all three delay packets owed and a far target. An NMI is
raised a cycle later in each of six returns, from two packets ahead of the
RETE, so that the take waits for the re-armed target. Every entry must reach
the handler within the 16 cycles of the interface, and at least one must be
taken at a re-armed target. ``irq_rearm_dma_latency`` does the same with
faults in each delay position, near and far targets, and loads in the first
two delay packets of RETE and in the re-armed second delay packet from a DTCM
bank that the DMA streams into.

``exception_entry_timing`` raises a write collision at every op offset of a
line outside any shadow. The vector entry of the exception must commit first
after the fault, 4 cycles after the take, because F0 requests the vector line
in the take cycle.

``irq_rearm_shadow_loads`` fills every shadow position that may hold a scalar
load or store, all on one DTCM bank. A misaligned access in delay packet 1 or
2 of a B faults, so RETE re-arms the B with EBD 3 or 2, and the re-armed
packets in positions 1 and 2 hold loads or stores, the faulting access among
them. Delay packets 1 and 2 of the RETE hold loads or stores as well, and two
variants add a load to the RETE packet. NOPs ahead of the RETE let the pin rise
at a fixed offset from the RETE's commit, from 8 cycles before it to 2 after,
one offset per return. Every offset runs with the NMI and with irq 0, with the
DMA idle and under FIXED bursts of 16 word or halfword beats to another row of
the bank. The bursts start at the B and end before the next return. Because
GIE is clear in the handler, an irq is counted from the cycle after the RETE
commits.

Every entry must reach the handler within 16 cycles, and each variant must
have an entry taken at the re-armed target. The faulting packet must enter EX1
4 cycles after the RETE, or in the cycle after the RETE's last delay packet
when bank waits hold that packet longer. The owed packets and the far target
must follow, and no AXI access may be made. The model checks the loaded
values, and the test writes the worst entry of each variant to
``entries.txt`` in the run's folder.

``irq_rearm_itcm_dma`` re-arms a B with EBD 3, 2 and 1 whose faulting packet
and owed packets fill whole lines from op 1, so that the owed packets span up
to four lines, with a far target. The DMA writes single bytes of a spare ITCM
word from each B until after the entry, and the NMI rises 0 to 15 cycles
after the packet two ahead of the RETE commits. Every entry must reach the
handler within 16 cycles. ``irq_rearm_vq_full`` leaves the vector queue with
4 free entries behind one-bank strided loads when a RETE with EBD 3 commits,
with a vector op in every delay and owed packet, and raises the NMI 0 to 3
cycles after the RETE. The entry must stay within 16 cycles, which needs the
RETE to wait for room for the owed packets. ``rearm_ebt_written`` moves
``ITCM_BYTES`` plus the target plus 2 into EBT before the RETE, faults again
in an owed packet, and checks that the branch lands on the target and that
EBT is saved aligned and wrapped.

A test can name the rule violations that the
model must flag (``loop_ls_move`` names a move to LS 3 packets before the
end), and any other flag fails it.

Reset and the RAM macros
~~~~~~~~~~~~~~~~~~~~~~~~

Every simulation binds ``tb_macro_checks`` to each SRAM macro model
(``sy_fakeram_model``). It fails the run when the enable, write enable, row
or write data of a macro changes in a time step in which the macro's clock
did not rise, because a real macro samples these pins against a setup window
that a zero-delay simulation does not have. A change caused by an edge
arrives in later delta cycles of that edge's time step, so the checker
compares only the time, and values settled before the first edge are not
checked.

The testbench drives every synchronous input in the time step of a rising
edge with nonblocking assignments, as a source clocked by ``clk_i`` does, so
the core samples each value at the next edge. This holds for ``run_i`` and
``step_i`` and for both AXI peers, which also enter reset at the first rising
edge that sees ``rst_ni`` low. Only ``rst_ni`` and the interrupt pins change
between edges.

``tb_port_checks`` fails a run in which a port offers or takes a transfer
while ``rst_ni`` is low. From the third rising edge of the run on, it also
requires ``exc_cause_o`` and ``irq_ack_id_o`` to be 0 at every edge with
``rst_ni`` low.

The reset tests assert ``rst_ni`` while the program runs, ``+reset_at``
cycles after ``run_i`` rose and ``+reset_offset`` percent of the period after
that edge (by default a random point in the first half), and the program
then runs again from boot under the model's check.

- ``reset_traffic`` resets under background DMA traffic into the DTCM.
- ``reset_first_cycle`` and ``reset_axi_outstanding`` hold ``run_i`` high
  through the reset, the second with a read outstanding on the master port.
  Both check that the DMA port accepts a write and a read in the first cycle
  out of reset and that the slave sees exactly the model's accesses after it.
- ``reset_mid_write`` resets while a loop stores in every packet (word, byte
  and halfword stores, aligned vector stores and vector stores off every bank
  boundary) and the DMA writes bursts into the DTCM. The seed selects the
  point in the cycle (90, 30, 60 or 75%), and three regions that no write
  targets must hold their image after the run.
- ``reset_twice`` runs the same loop and traffic and asserts ``rst_ni`` again
  1, 2 or 3 rising edges after it rose (``+reset_again``, 3, 1 and 2 for
  seeds 1 to 3), at the point of the cycle that ``+reset_again_offset``
  gives, while the program and the DMA start again. The program must then
  run from boot, and the same regions must keep their image.

Formal proofs
-------------

``make formal`` proves three properties with SymbiYosys at small sizes: the
vector queue passes every entry once and in order, the DTCM arbiter grants
the DMA and the scalar side within their bounds, and the ITCM grants the DMA
and the fetch within theirs. Every proof of these closes by
k-induction, so none is bounded. It also proves the bounds on the vector
side's wait, partly by bounded runs (Vector side waits, below). The proof forms are single-expression
assertions in the RTL itself, so the same checks run in every simulation.
The ITCM bounds are the exception. They are held in a testbench checker,
``tb_itcm_checks``, which the prover instantiates beside ``sy_fetch_itcm``
and every simulation binds to that module. The
prover takes no implication or sequence, so the sequence forms of the bounds
are compiled out under ``FORMAL`` and the counter forms beside them carry the
bounds to the prover. The prover reads the assertion macros from
``dv/formal/macros.svh``, where the implication and unknown-value macros are
empty. Each task reads the design through a small environment in
``dv/formal`` that resets it in the first cycle and leaves every other input
free, apart from the interface rules listed below.

.. list-table::
   :header-rows: 1

   * - Task
     - Design and size
     - Inputs
     - Method
   * - ``vq`` ``depth3``, ``depth4``, ``depth8``
     - ``sy_vq`` with ``VQ_DEPTH`` 3, 4 and 8
     - push, pop, entry and reset free
     - induction, k = 2
   * - ``dtcm`` ``banks4_full``, ``banks2_full``
     - ``sy_dtcm`` with its banks, 4 banks of 64 bits or 2 banks of 128 bits, 128 bytes
     - full core load
     - induction, k = 16
   * - ``dtcm`` ``banks4_any``, ``banks2_any``
     - as above
     - any core load
     - induction, k = 16
   * - ``dtcm`` ``cover_banks4``
     - 4 banks of 64 bits
     - full core load
     - cover, 12 cycles
   * - ``itcm`` ``issue4_fetch``, ``issue8_fetch``
     - ``sy_fetch_itcm`` with its RAM, ``ISSUE_W`` 4 with 128 bytes or ``ISSUE_W`` 8 with 256 bytes
     - full fetch load
     - induction, k = 8
   * - ``itcm`` ``issue4_dma``, ``issue8_dma``
     - as above
     - full DMA load
     - induction, k = 8
   * - ``itcm`` ``issue4_any``, ``issue8_any``
     - as above
     - any load
     - induction, k = 8
   * - ``itcm`` ``cover_issue4_fetch``, ``cover_issue8_fetch``
     - as above
     - full fetch load
     - cover, 10 cycles
   * - ``itcm`` ``cover_issue4_dma``, ``cover_issue8_dma``
     - as above
     - full DMA load
     - cover, 10 cycles
   * - ``vbank`` ``banks4_any``, ``banks2_any``
     - ``sy_dtcm`` with its banks, 4 banks of 64 bits or 2 banks of 128 bits, 128 bytes
     - any load
     - induction, k = 12
   * - ``vbank`` ``banks4_dma``
     - 4 banks of 64 bits
     - no scalar request
     - induction, k = 12
   * - ``vbank`` ``cover_banks4``
     - 4 banks of 64 bits
     - any load
     - cover, 12 cycles
   * - ``vdrain`` ``vissue``
     - ``sy_vissue`` with ``VLEN`` 64
     - queue head and load-store ready free
     - induction, k = 2
   * - ``vdrain`` ``vlsu``
     - ``sy_vlsu`` with ``VLEN`` 64, 8 banks of 32 bits, 256 bytes
     - issue rule, grant free
     - bounded, 22 cycles
   * - ``vdrain`` ``vlsu_cover``
     - as above
     - as above
     - cover, 22 cycles
   * - ``vdrain`` ``drain``
     - ``sy_vq`` with ``VQ_DEPTH`` 1 feeding ``sy_vlsu`` as above
     - issue rule, grant free
     - bounded, 24 cycles
   * - ``vdrain`` ``drain_cover``
     - as above
     - as above
     - cover, 24 cycles

A task passes only on a full proof, on a bounded run to its depth without a
counterexample, or for a cover task when every cover statement is reached. A failed, undecided, crashed or timed-out task (30
minutes, or 2 minutes for the ITCM tasks) fails the target, and so does a
prepared model that holds a constant x, which is how an undriven input would
reach the prover. The 27 tasks run four at a time, or ``FORMAL_JOBS`` at a
time, the deepest first. They took 1319 s of wall time three at a time on a
shared machine with a load average near 80 (``make formal FORMAL_JOBS=3``),
when they still ran in the order of their files. The ``vdrain`` tasks took 25
to 1008 s each and every other task at most 253 s.
The eighteen tasks before the vector side's took 142 s on a quieter machine.
Each proof was also run once by hand on a copy of the RTL with a planted
fault, an arbiter that never gives the DMA its turn and a queue head that
never selects slot 2, and neither proof passed. No planted fault was run
against the ITCM proof, whose cover tasks show instead that each of its bounds
lowered by one fails.

Vector queue
~~~~~~~~~~~~

The assertions of ``sy_vq`` keep a reference queue beside the design. Every
accepted push (``push_i`` while not full) is copied into the reference slot
of its push count, and the checks below hold in every cycle out of reset.

- A pop (``pop_i`` while the head is valid) presents the copy of its pop
  count (``PopReturnsOldest``).
- No pop happens while the pushes do not exceed the pops (``NoPopWithoutPush``).
- The head is valid whenever the pushes exceed the pops (``HeadOffered``),
  and ``full_o`` is high exactly when ``VQ_DEPTH`` entries are held
  (``FullOnlyWhenFull``).

The entries are free inputs, so an entry that is lost, popped twice or
overtaken makes some pop differ from its reference copy, and the proof covers
every entry rather than a chosen one. The pointer, count and slot checks
(``ReadPointerMatches``, ``SlotValidInWindow``, ``SlotHoldsReference`` and
their neighbours) are the strengthening that closes the induction. Depth 3
covers the wrap of a queue whose depth is no power of two, and depth 8 is the
small build's queue.

DTCM grant bounds
~~~~~~~~~~~~~~~~~

The proof runs the real ``sy_dtcm``, ``sy_tcm_bank`` and ``sy_ram_sp``. At
four banks of 64 bits a DMA beat is split into two bank words that are granted
on their own, as the small build splits it into four, and at two banks of 128
bits a beat is taken whole, as in the large build. The bank RAM is built from
flops at this size. The bounds are counted in consecutive cycles in which a
requester asks and is not granted.

.. list-table::
   :header-rows: 1

   * - Requester
     - Longest wait
     - Assertions (proof, simulation)
   * - DMA requester of a bank, either path
     - 3 cycles, so it is granted within 4 cycles
     - ``dma_wait_formal``, ``dma_grant_bound``
   * - Scalar request
     - 3 cycles: a merge cycle, one DMA grant and that grant's merge cycle
     - ``scalar_wait_formal``, ``scalar_wait_bound``
   * - One DMA path alone
     - 7 cycles, because the other path can take one DMA turn first
     - ``dma_path_formal``, ``dma_path_bound``

Under full core load the scalar side requests in every cycle and the vector
packet requests every bank in every cycle. The write enables and byte masks
stay free, so partial writes and their merge cycles occur on both. Because the
scalar request always blocks one bank, the vector beat never completes under
that load, although its other banks are granted, so the any-load tasks prove
the same bounds with every request free, which includes complete beats. The environment assumes the interface
rules, and each of them is also an assertion of ``sy_dtcm`` in simulation:

- A scalar access is a naturally aligned word or part of one inside the DTCM
  and is held unchanged until granted (``scalar_held``).
- A DMA beat is 16-byte aligned inside the DTCM, has the direction of its path
  and is held unchanged until granted (``dma_write_held``, ``dma_read_held``).

The cover task reaches a wait of 3 cycles for the scalar request and for the
DMA on every bank, so neither bound can be lowered. The vector side's bound
is checked apart, under Vector side waits.

ITCM grant bounds
~~~~~~~~~~~~~~~~~

The proof runs the real ``sy_fetch_itcm`` and ``sy_ram_sp``, with the RAM
built from flops at this size. ``ISSUE_W`` 4 is the small build's line of 128
bits, which a DMA beat fills, and ``ISSUE_W`` 8 is the large build's line of
256 bits, of which a beat fills one half. Every fetch reads both banks (lines
L and L+1), so the DMA and the fetch contend in every cycle in which both
ask. The bounds are counted as for the DTCM, in consecutive cycles in which a
requester asks and is not granted, and every task proves all three
assertions. Every task also proves ``row_of_access`` in the RTL, which
requires each enabled bank to take the row of the request it granted. The
row select takes the fetch request last and may leave a bank that neither
reads nor writes at any row, so only enabled banks are checked.

.. list-table::
   :header-rows: 1

   * - Requester
     - Longest wait
     - Assertion
   * - DMA beat
     - 2 cycles: the merge cycle of its own previous partial write and one fetch grant
     - ``itcm_dma_wait``
   * - Fetch request
     - 3 cycles: a merge cycle, one DMA grant and that grant's merge cycle
     - ``itcm_fetch_wait``
   * - Both in one cycle
     - never granted together
     - ``itcm_one_grant``

The fetch request is free in every task, because its port carries no rule.
The environment assumes the DMA's interface rules, and the checker asserts
them in simulation: a beat is 16-byte aligned inside the ITCM and is held
unchanged until granted (``itcm_dma_form``, ``itcm_dma_held``). The write
direction, data and strobes stay free, so partial writes and their merge
cycles occur. Under full fetch load the fetch asks in every cycle, and under
full DMA load a beat is offered in every cycle.

The cover tasks reach a DMA wait of 2 cycles under full fetch load and under
full DMA load, and a fetch wait of 3 cycles under full DMA load, so neither
bound can be lowered. Under full fetch load only the DMA wait is covered.

Vector side waits
~~~~~~~~~~~~~~~~~

The vector side waits at three points: a bank beat of the load-store unit
waits for the DTCM, a packet waits in V1 for its beats, and the queue head
waits for V1. We bound each at the signals between the units, in two
testbench checkers that every simulation binds and the prover instantiates
beside the units: ``tb_vbank_checks`` at the vector ports of ``sy_dtcm`` and
``tb_vdrain_checks`` at the queue, issue and bank signals in ``sy_dsp``. Each
bound is a counter of the kind used for the ITCM, so the prover and the
simulator run the same assertion.

.. list-table::
   :header-rows: 1

   * - Wait
     - Bound
     - Assertion
   * - vector bank beat, counted from the last cycle in which a scalar request asked for one of its banks
     - 3 cycles
     - ``vbank_wait``
   * - load-store packet in V1, cycles not spent waiting for a grant
     - ``2 * VLEN/8 + 1`` while held, and ready in the next such cycle
     - ``vls_packet_cycles``
   * - queue head
     - popped exactly in the cycles in which the load-store unit is ready
     - ``vq_head_issues``, ``vls_issue_with_pop``
   * - full queue, cycles not spent waiting for a grant
     - ``2 * VLEN/8 + 1``
     - ``vq_full_cycles``

The packet bound is one bank beat for each contiguous op, and one selection
cycle and at most one beat per byte for each strided op, whose bytes can
all sit in different rows of one bank. No vector unit interlocks on its
operands, so the head waits for nothing else, and a full queue frees its
head in the cycle in which the packet in V1 takes its last beat. The queue
can only fill in the second cycle of that packet or later, because a push
into its last free entry in the cycle of a pop leaves it one short of full.

The ``vbank`` tasks run the real ``sy_dtcm`` at the sizes of the DTCM proof.
The environment assumes the interface rules of that proof and one more, which
``vbank_held`` asserts in simulation: a vector beat keeps its set of banks
until it is granted. Rows, data and byte enables stay free, so partial writes
and their merge cycles occur on every requester. The any-load tasks leave
the scalar request free, and ``banks4_dma`` holds it off so that only the
DMA contends.

The arbiter grants each bank of a vector beat on its own, by the rules that
hold for a scalar access on that bank, and the beat is granted with its last
bank. Each bank therefore gives the DMA at most one turn and two merge cycles
before the beat takes it. The cover task reaches a wait of 3 cycles, so the
bound cannot be lowered. When the beat was granted all its banks in one cycle
or none, these tasks failed. A DMA word could take a bank of a blocked beat
even where the core held the turn, and the merge cycles of partial DMA writes
on the banks of the beat in turn kept it waiting as long as the DMA streamed.
The top-level test ``vls_dma_partial`` repeats that case through the AXI
slave, with a stream of one partial beat per cycle against a loop of
unaligned vector loads, which then ran until the watchdog ended it. It now
passes on the small, large and mid-span builds (``make test``).

The ``vdrain`` tasks use 64-bit vectors, the narrowest that ``sy_vissue``
elaborates, and 256 bytes of DTCM, so that the 8 bytes of a strided op can
fall in 8 rows of one bank. The grant is free in every cycle, so the counts
cover any bank contention. The environments assume only that the load-store
slots of an entry hold load-store ops, as decode places them, and ``vlsu``
also that a packet is issued only while the unit is ready. ``vissue``
proves the issue rule on the real ``sy_vissue``. The ``vlsu`` and ``drain``
tasks join ``sy_vlsu`` to the queue through that rule rather than through
``sy_vissue``, whose vector register file and datapath the prover cannot
prune and which took over a minute a step. A queue of one entry is full
whenever it holds a packet, and the argument does not depend on the depth.
The bounds of ``vlsu`` and ``drain`` are bounded runs. They check every
packet issued early enough to reach its bound within the depth, and they say
nothing of a later packet that starts from a state not reached by then. The cover tasks
reach both bounds, a packet held and a queue full for ``2 * VLEN/8 + 1``
cycles each, with two strided ops over one bank, so neither can be lowered.

Running
-------

``make test`` runs every test on the small and large builds with seed 1, and
the random programs with seeds 1 to 8, in one pool of runs. The mid-span build
runs the set of tests below with the same seeds. ``make random`` runs the
random programs alone, with seeds 1 to 8 on the three builds. ``make mutants``
runs the mutant table and ``make formal`` the proofs. ``make test BUILD=small
TESTS=fir SEED=2`` runs one case with another seed, and tests named in
``TESTS`` run on every build, the mid-span one included.
The test ``random_mix`` runs a generated program under random interrupts and
NMIs, with background DMA traffic into the DTCM, DMA rewrites of its own ITCM
lines from random commits, and one bus error, and it takes any seed.
``python3 dv/run_tests.py --model-only`` checks the programs on the model alone.

``dv/tests/known_issues.txt`` is the project's one list of known issues. It
holds failing tests, missed targets and features not yet built, one line each
with its reason. A test line starts with the test's name, which may be
followed by the builds, seeds and simulators that it fails on, in brackets:

.. code-block:: text

   <test> [verilator small seed 1] <reason>

A bracket may name any of these (``small``, ``large``, ``mid``, ``seed`` with
one or more numbers, ``verilator`` or ``simulator``), and a line without one
covers every build, seed and simulator. A failure is reported as a known issue
only when a line of its test covers its build, seed and simulator, and any
other failure of the test fails the run, ``make coverage`` included. Every
listed failure still runs and is reported. A word in brackets that is none of
these stops the runner before any test runs.

Mid-span build
~~~~~~~~~~~~~~

The mid-span build is not shipped. It is checked so that no width or size is
hard-wired to the values of the small or large build, and a set of 36 tests
and the random programs is enough for that. The set is ``TESTS_mid`` in the
Makefile, and every parameter in which the build differs is exercised by
several of its tests:

.. list-table::
   :header-rows: 1

   * - Parameter or feature
     - Mid-span value
     - Tests
   * - fetch width and ITCM size
     - ``ISSUE_W`` 8, 64 KiB
     - ``branch``, ``branch_delay_lines``, ``line_span_redirect``, ``br_pc_wrap``, ``illegal``
   * - scalar units
     - ``N_SALU`` 2
     - ``salu``, ``dotnew``
   * - vector width
     - ``VLEN`` 512
     - ``valu``, ``valu_types``, ``vmac``, ``vperm``, ``vls``, ``vext_sync``
   * - vector queue
     - ``VQ_DEPTH`` 16
     - ``sync_full_dma``, ``vext_sync``
   * - DTCM size and banks
     - 128 KiB, 16 banks of 64 bits
     - ``vls``, ``vls_strides``, ``vls_dma_partial``, ``collision``, ``scalar_mem``
   * - DMA
     - as the large build
     - ``dma_check``, ``dma_traffic``, ``fir_dma``, ``vls_dma_partial``, ``sync_full_dma``
   * - interrupts
     - as the large build
     - ``interrupts``, ``irq_latency``, ``irq_priority``
   * - hardware loops
     - as the large build
     - ``loops``, ``loop_overflow``, ``backedge_timing``, ``loop_return_edges``
   * - kernels
     - every kernel
     - ``fir``, ``fir_dma``, ``kern_autocorr``, ``kern_dot``, ``kern_iir``, ``kern_lms``, ``kern_maxidx``, ``kern_vq``
   * - random programs
     - seeds 1 to 8
     - ``random_prog``

The other 98 tests do not run on the mid-span build in ``make test``. With
seed 1 they took 879 s of the 1,421 s of CPU time that every test took on
that build, on a shared and heavily loaded machine (``make test`` before the
set was introduced, ``cpu_times.txt`` in its work folder). They check features
whose logic does not change between the widths above, and they run on the
small and large builds. Naming them in ``TESTS`` runs them on the mid-span
build as well. One of them, ``br_target_wrap``, goes with ``br_pc_wrap`` and
faults in each delay packet of a B or BR whose target lies past the top of the
ITCM, then checks that the EBT the handler reads holds that target modulo
``ITCM_BYTES``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Does not run
   * - ``make lint``
     - Verilator lint with every warning and slang with warnings as errors, on the RTL and the macro models of each build
     - the testbench, the unit testbenches or the model
   * - ``make elab``
     - synthesis elaboration of each build with latches, combinational loops and undriven or multiply driven nets refused
     - the macro models, which are black boxes, or any mapping or timing
   * - ``make unit``
     - the RAM wrapper, decode, vector queue and DTCM testbenches on the simulator, the DTCM one on the small and the large geometry
     - the mid-span geometry
   * - ``make test``
     - every top-level test and kernel with seed 1 on the small and large builds and the mid-span set on the mid-span build, with the random programs on seeds 1 to 8, on the simulator, checked against the model
     - other seeds, the 98 tests outside the mid-span set on that build, coverage
   * - ``make random``
     - random programs with seeds 1 to 8 on the three builds
     - interrupts, exceptions or DMA traffic, which the generator does not produce
   * - ``make coverage``
     - every top-level test with seed 1 and the random programs with seeds 1 to 8 under Verilator on the small and large builds, with assertions, line, branch and user coverage, and the report below
     - the mid-span build (add it with ``COVERAGE_BUILDS``), toggle or expression coverage, the unit testbenches
   * - ``make mutants``
     - each row of the mutant table on a copy of the RTL, with its own test on the small build and seed 1
     - the large and mid-span builds

Coverage
--------

``make coverage`` builds the top-level testbench with Verilator, with
assertions, line, branch and user coverage on, for each build in
``COVERAGE_BUILDS`` (small and large by default). It runs every top-level test
with seed 1 and the random programs with seeds 1 to 8, at most
``COVERAGE_JOBS`` runs at a time (default 4). The builds are compiled side by
side, and the runs of a build start as soon as its testbench is built.
``dv/coverage/report.py`` merges
the runs' coverage data and writes ``coverage_report.txt`` and
``coverage_missed.txt`` under ``build/coverage``. The target fails when a test
fails outside the known issues, when a run leaves no coverage data or the data
cannot be parsed, when line or branch coverage of the RTL named by
``rtl/sy_dsp.f`` is below 90%, or when a cover point of the plan has no hit.
Every exclusion of a line, branch, file or cover point sits in
``dv/coverage/exclusions.txt`` with its reason.

Verilator gives the testbench a random initial state as well as the core in
the random initial state tests, where the simulator randomizes only the core.

Verilator inlines tasks and keeps the locals of each call site in one place,
so two calls from one call site that are in flight at once share them. A
testbench task with timing must not be called again from a call site while
an earlier call from it still runs, which is why the ITCM rewrites and the
FIXED write streams each go out one at a time from a single process.

The cover points sit in ``dv/coverage/tb_cover.sv``, which is bound into the
testbench only for coverage runs. They read the ports, the trace signals and
the request ports of the DTCM and the vector queue. Each committed packet is
classified from the op words that the trace carries, so a copy that fetch or
the loop buffer kept across an ITCM rewrite counts as the words that ran. The
counts are read from the coverage data, because covergroup
``get_coverage()`` returns 0 under Verilator.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
   * - ``guard_cg``
     - every op class (SALU, CTL, SLS, VALU, VMAC, VLS) crossed with every guard form (none, true, complement, ``.new``)
   * - ``valu_type_cg``
     - VARITH, VARITHS, VSHI, VSHR, VCMP, VCMPS, VBCST and VSHUF crossed with int8, int16, int32 and complex int16
   * - ``mac_type_cg``
     - every VMAC op, whose element type is fixed by the op
   * - ``dotnew_cg``
     - ``.new`` guards, scalar sources and vector scalar operands, crossed with a producer that passes its guard or is predicated off
   * - ``irq_cg``
     - irq 0 to 15 and the NMI crossed with the boundary they are taken at: an ordinary packet, a loop back-edge, the last pass of the inner loop, the last pass of the outer loop, the packet after a SYNC
   * - ``exception_cg``
     - causes 1 to 5 and the double fault
   * - ``dma_burst_cg``
     - DMA reads and writes crossed with FIXED, INCR and WRAP bursts
   * - ``vls_cg``
     - contiguous and strided accesses crossed with a start off a bank word and with a wrap past the top of the DTCM
   * - cover properties
     - a SYNC after the vector queue was full, and every pair of DTCM requesters (scalar, vector, DMA write, DMA read) asking for one bank in one cycle

A boundary is classed by the last committed packet before the interrupt. It
is a back-edge when that packet is the end packet of an active loop and the
return address is the loop start, and the last pass of that loop when the
return address is anything else.
