Architecture
============

Stackyard-DSP is one parameterized core, ``sy_dsp``. The scalar side fetches,
decodes and executes execute packets in order and forwards the vector part of
each packet into the vector queue. The vector side drains the queue in order
through its own pipeline. Both sides expose their latencies, so the hardware
never interlocks on registers. One clock ``clk_i`` runs the whole block. The
asynchronous active-low reset ``rst_ni`` reaches the registers through a
two-flop synchronizer, so they enter and leave reset on clock edges, while
the handshake and pulse outputs are held low from the moment ``rst_ni`` falls.

Builds
------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small
     - Large
     - Meaning
   * - ``ISSUE_W``
     - 4
     - 8
     - ops per fetch line and per execute packet at most
   * - ``VLEN``
     - 128
     - 1024
     - vector register bits
   * - ``N_SALU``
     - 1
     - 2
     - scalar ALUs
   * - ``VQ_DEPTH``
     - 8
     - 16
     - vector queue entries (packets)
   * - ``ITCM_BYTES``
     - 32768
     - 65536
     - two banks of fetch lines, even and odd
   * - ``DTCM_BYTES``
     - 65536
     - 262144
     - data TCM
   * - ``DTCM_BANKS``
     - 8
     - 16
     - low-order interleaved banks
   * - ``DTCM_BANK_W``
     - 32
     - 128
     - bank width in bits

Every value between the two builds elaborates, and CI also builds a mid-span
configuration (``VLEN`` 512, 16 banks of 64 bits, 128 KiB DTCM).

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - F0
     - ``sy_fetch`` and ``sy_fetch_follow``
     - next fetch address, request to both ITCM banks (lines L and L+1)
   * - F1
     - ``sy_fetch``
     - ITCM data into the fetch buffer
   * - PA
     - ``sy_fetch_pa`` and its submodules
     - parallel-bit scan, packet assembly, loop decisions, loop-buffer read and capture, sequence tag
   * - DC
     - ``sy_dispatch``, ``sy_decode``
     - op decode, class crossbar, legality, ``.new`` candidates, collision matrix, one-hot register read selects
   * - EX1
     - ``sy_salu``, ``sy_branch``, ``sy_sls``, ``sy_vcap``, ``sy_ctrl``
     - register read, SALU, guards, branch resolution, addresses, vector operand capture, commit decision
   * - EX2
     - ``sy_sls``, ``sy_dtcm``
     - scalar DTCM bank arbitration and SRAM access, AXI access
   * - EX3
     - ``sy_sls``
     - load alignment and write-back
   * - VR
     - ``sy_vissue_stage``, ``sy_vissue_rf``
     - queue head, vector and lane-predicate register read, VALU decode and adder operands, issue
   * - V1..V3
     - ``sy_valu``, ``sy_vperm``, ``sy_vmac``, ``sy_vlsu``
     - unit stages. A result of latency L is written at the end of VR + L - 1

A result written at the end of cycle ``issue + L - 1`` is read by the packet
issued ``L`` cycles later, so plain registered writes meet every latency
without bypass paths. A stall holds the stalled stage and every younger stage
while older work runs on. Under the shadow rules of the instruction set this
can only make results land earlier relative to later packets.

On the scalar side, EX1 is held by the vector queue being full, by SYNC, by an
EX2 bank wait, by an AXI access in flight, and by the branch commit rule. On
the vector side only the load-store bank stage (V1) can stall, and it holds
vector issue with it. VALU and VMAC have no stall input.

The vector side never waits for operands, so the queue head issues in the
first cycle in which V1 is free or takes its last bank beat. A packet spends
at most ``2 * VLEN/8 + 2`` cycles in V1 outside bank waits (34 in the small
build, 258 in the large): one beat for each contiguous op, and one selection
cycle and at most one beat per byte for each strided op. The DTCM grants each
bank of a beat on its own and returns the load data of the whole beat in the
cycle after its last bank, so each beat waits at most 3 cycles once the
scalar side leaves its banks alone. A held EX1 sends no new scalar access,
and the one already in EX2 is granted within 4 cycles, so a full queue must
hold EX1 for at most ``8 * VLEN/8 + 6`` cycles (134 in the small build, 1030
in the large). Contiguous packets take two beats at most, which bounds that
hold at 12 cycles.

Interfaces between units
------------------------

The bundles are packed structs in ``sy_pkg``. Every write port carries the
sequence tag of its packet, which the testbench's commit monitor uses and
synthesis removes.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Bundle
     - Timing
   * - ``sy_fetch``
     - ``sy_dispatch``
     - ``fetch_pkt_t``, with ``ready`` back
     - one packet a cycle from the PA register
   * - ``sy_dispatch``
     - EX1 units, ``sy_ctrl``
     - ``dec_pkt_t``
     - the EX1 register, held while EX1 stalls
   * - EX1 units
     - ``sy_ctrl``
     - hold, exception and guard-pass bits
     - combinational in EX1
   * - ``sy_ctrl``
     - all
     - commit, ``redirect_t`` (flush)
     - commit is the cycle's decision, a flush clears DC and EX1
   * - EX1
     - ``sy_fetch``
     - ``commit_t``
     - branch target reaches F0 in the commit cycle, a BR target one cycle later from the pending-branch register unless a flush comes in that cycle
   * - ``sy_ctrl``
     - ``sy_fetch``
     - ``loop_state_t``
     - committed loop registers, reloaded on a flush
   * - ``sy_vcap``
     - ``sy_vq``
     - ``vq_entry_t``
     - atomic enqueue in the commit cycle
   * - ``sy_vq``
     - ``sy_vissue``
     - head entry and pop
     - pop in VR
   * - ``sy_vissue``
     - ``sy_vlsu``
     - VLS op with address, stride, store data and mask
     - issue in VR, bank stage in V1
   * - ``sy_sls``, ``sy_vlsu``, ``sy_dma_slave``
     - ``sy_dtcm``
     - per-bank requests, grants, read data
     - grant in the request cycle, data the cycle after
   * - ``sy_dma_slave``
     - ``sy_fetch``
     - ``dma_req_t`` into the ITCM
     - grant in the request cycle, data the cycle after

Commit
------

``sy_ctrl`` commits the packet in EX1 when no unit holds it, no exception is
raised and no interrupt is taken. All writes of latency 1, the vector enqueue,
the branch, the loop updates and the start of a scalar memory access happen
only in the commit cycle. A packet that is not committed has no effect, which
keeps exceptions and interrupts precise.

A packet holding a branch op, whether its guard passes or not, commits only
when the vector queue has at least 4 free entries and its three delay packets
are already in the front end. Until then it waits in EX1, where an interrupt
can still pre-empt it. Its delay packets can then stall only on scalar bank
waits, which bounds interrupt entry. The target of a BR comes from the
register file bypass, so F0 requests its lines one cycle after the commit.
When the target has to be fetched, a taken BR leaves one empty EX1 cycle after
its third delay packet, and its target enters EX1 5 cycles after the commit
(4 for B and the returns). The empty cycle is no packet boundary for
interrupts. Exception entry requests the vector line in its take cycle, so
the vector entry enters EX1 4 cycles after the take. An AXI master access goes out only in a
cycle in which its packet could otherwise commit, and from then on the packet
is not pre-empted.

A RETE with EBD set is a return to EPC like any other, and its commit bundle
carries EBD and EBT. The packets from EPC on are the last EBD delay packets of
the branch that RETE re-arms. ``sy_branch`` loads its pending count and
target from EBD and EBT when the third delay packet of the RETE commits, and
PA does the same when the RETE lands, so both mark the owed packets as delay
packets and land on EBT after them. The RETE waits for EBD more free queue
entries than a branch, because the owed packets may hold vector ops too.
They are fetched after the commit, so unlike the delay packets of a branch
they can also wait for the ITCM. PA requests the lines of EBT as a branch
target once the last owed packet, or the last two, have their lines in the
fetch buffer. With no waits a far EBT enters EX1 7 cycles after the RETE for
EBD 1 and 2 and 8 cycles after it for EBD 3, after two empty EX1 cycles for
EBD 1 and one otherwise. A near EBT follows the last owed packet directly.

Fetch, loops and ITCM writes
----------------------------

F0 fetches two lines at a time into an 8-line fetch buffer, and PA assembles
packets from it or reads them from the 32-slot loop buffer. PA is split into
the lookup of the fetch buffer (``sy_fetch_lookup``), the pre-decode of the
control op (``sy_fetch_predecode``), the loop decisions (``sy_fetch_loop``
with its registers in ``sy_fetch_loop_state``), the loop buffer
(``sy_loop_buffer``) and the queue to decode (``sy_fetch_queue``).

Slots are taken in execution order, as the instruction set counts them. PA
keeps the capture pointer, and each loop remembers the slot of its start
packet for its back-edges. A packet in a loop region that the loop buffer does
not hold at its slot is read from the fetch buffer and captured there, so a
pass that takes another path than the one before records over it. The pointer
past slot 31 raises the loop-overflow exception. Such a packet waits in PA
while a guarded move to LS or a move to LC or LE is in flight, because after a
move to LS it raises none. Behind an unguarded move to LS it leaves PA at
once, without the overflow and unrecorded, because it runs after that commit
or is discarded with the move. PA marks that packet with an overflow flag of
its own rather than the packet exception, so decode keeps its ops and
``sy_ctrl`` ranks an illegal op, a write collision or a misaligned access of
the packet ahead of the overflow. A setup with count 0 runs in PA as a loop
with count 1, and its end packet writes LC to the 0 that it already holds.

A capture writes the loop buffer a cycle after the packet leaves PA, and it
stays provisional until that packet commits. A flush undoes the captures of
the packets it discards, because those packets never ran. A capture into an
empty slot is dropped, and one that replaced another entry brings that entry
back from an undo record (4 records, one per packet after PA), one record per
cycle while PA waits. The commit of a move to LS ends recording for its pass,
so it undoes the captures behind it in the same way, but only where they
replaced a recording that a live loop covers. Every other capture behind the
move stays as a stand-in (below), and PA runs on.

A halt keeps the capture position of the oldest discarded packet, which PA
stores by sequence tag for the packets in flight, and the flush that leaves
the halt keeps it as well. The position includes the state of a pass
after a move to LS, because a halt does not end that pass.

Neither buffer follows DMA writes. A loop-buffer entry is either a recording,
which a recording pass replays at its slot, or a stand-in for fetch. Stand-ins
are left where the instruction set records nothing: by an inner loop in an
outer pass that records nothing, and by the packets behind a move to LS. A
recording pass that reads a stand-in records it, with its marks. A stand-in
never replaces a recording that a live loop covers, so such a slot keeps its
recording and that pass reads the packet from the fetch buffer. Each entry
carries two marks:

.. list-table::
   :header-rows: 1

   * - Mark
     - Set by
     - Cleared by
   * - written
     - a DMA write to a line of the packet (its own line, and the next one
       when it crosses), or a capture from a fetch-buffer copy that the DMA
       wrote after its fetch
     - a capture into the slot
   * - stale
     - a redirect (a landing in PA or a flush) while written
     - a capture into the slot

A pass that records nothing (after a move to LS, from the move leaving PA
when it has no guard, and after a return into a body, inner loops included)
reads no stale entry, so it reads those packets from the fetch buffer. Behind a
guarded move to LS in flight, a packet whose slot is stale waits for the
commit, because the guard decides between the recording and fetch. A written
stand-in goes at the next redirect. We keep the copies as the rules of the
instruction set allow and drop them at the points the rules name:

.. list-table::
   :header-rows: 1

   * - Copy
     - Serves until
   * - Fetch-buffer line that the DMA did not write after its fetch
     - it leaves the buffer
   * - Fetch-buffer line that the DMA wrote after its fetch (the write marks
       every copy of its line, one whose data is still in F1 included)
     - the landing in PA of the first taken branch or return that commits
       after its fetch, or a flush
   * - Loop-buffer recording that a committed live loop covers (LS up to LE
       modulo ITCM_BYTES)
     - a pass reaches another packet at its slot. It stands in for fetch
       until it is stale
   * - Loop-buffer stand-in that a committed live loop covers
     - a recording pass reaches another packet at its slot, or the first
       redirect after a DMA write to its lines
   * - Released loop-buffer entry (no committed live loop covers it)
     - the next redirect. Only the exit through the held trace reads it

A branch lands in PA when the packet after its third delay packet is next,
so the delay packets keep the lines that the branch commit rule promised
them, and a copy read after the commit, such as the target, serves on. From then on the lookup ignores a dead copy, and F0 reads its line
again into the same entry when it has nothing more urgent, after the side
buffer, a PA refetch and a moved loop boundary and before sequential fetch.
An exit whose lines wait behind a body running from the loop buffer then
finds them current. Flushes (interrupt and exception entry, halt, resume
and step) empty the fetch buffer. The loop buffer judges cover from the
committed LC, LS and LE, because PA decrements ahead of commit, and it
releases nothing while a setup or loop-register move is in flight or while
the rest of a pass runs against the start before a move to LS.

A move to LS is read in EX1, so F0 fetches the new start a cycle after the
commit, below the side-buffer read of interrupt entry. With the move 4
packets before the end packet the start reaches EX1 right after it. The
rest of the pass reads the slots against the old start as stand-ins, without
capture, and the next pass is recorded from the slot of the new start. A
setup of the inner loop in that rest does not end it, and the inner loop
leaves its own stand-ins there, from the capture pointer.

A move to an earlier LE keeps the loop buffer. When the pass reaches the new
end before the line of the last packet taken from the fetch buffer, F0 fetches
the lines after it in the same way, because the slots after the new end may
hold other packets.

After a return into the body of a live loop, and after a move to LS once the
pass it came in has ended, the outermost live loop neither reads nor captures
until its next back-edge or a setup. The capture pointer still counts the
outer packets of such a pass, so an inner loop that starts in it takes the
slots that it has in a recorded pass. It reads the recordings there as
stand-ins and leaves stand-ins in the slots that hold none, so its back-edges
read the loop buffer, and the outer head and the outer packets keep their
slots. It captures only while a slot is free and raises no loop overflow
before the outer back-edge, as the instruction set has it for that pass.
Interrupt and exception entry keep the capture position of the discarded
packet (two entries, for a nested handler), and a return to that packet in a
live body goes on from it, because the handler's own loops move the pointer.
When the DMA has written a line of such a body and a redirect has followed,
the slots of the written packets are stale, and the inner passes read those
packets from the fetch buffer. Such a read pops no line, like a read of the
loop buffer, so their lines stay in the fetch buffer for the next inner pass.

A move to LS that keeps the start leaves its pass recorded up to the first
packet that runs from the fetch buffer after the commit, and the next pass
replays that head from the loop buffer. The lines after the head have been
popped by then, so PA keeps the line of that packet (the rest line), one for
each loop, since an inner loop can move LS in the rest of an outer pass that
moved LS as well. A pass that records nothing needs its start line in the same
way. F0 therefore follows the back-edges of such passes, inner or outer, to
the first line that the next pass reads from the fetch buffer:

.. list-table::
   :header-rows: 1

   * - Pass before the back-edge
     - F0 follows
     - Line
   * - records nothing (after a return or a move)
     - once, since the pass after it records
     - start line
   * - replays a head and reads an unrecorded rest (rest hint in PA)
     - every back-edge while the hint holds
     - rest line

F0 follows once it has requested the end lines of the pass. For a loop with
the rest hint it then fetches the next pass up to the line after its end
packet and waits until PA reports the followed back-edge, a cycle after the
end packet leaves PA. It then follows the next back-edge, or fetches on to the
exit lines once the count has dropped to 1, so the exit takes no cycle, and a
pass cut short by a move to LC or lengthened by a move to LE finds its next
line as well. End lines that both loops share are held only for the inner
loop, whose back-edges come first. F0 cannot tell whether it fetches a pass of
the outer loop there, so it does not wait for the outer one. A follow of one
loop drops the record that F0 followed the other, whose followed lines the
passes in between pop, so that back-edge is followed or steered again. A
packet that misses the line at which F0 waits is fetched again by PA. The hint
is set at the first packet of an unrecorded rest and ends at a back-edge
without one, a setup of that loop, a taken branch out of its body, a return, a
flush, a move of a loop boundary and a move to LS of the other loop. The last
keeps F0 from fetching an outer pass ahead while the inner passes read their
rest from the fetch buffer, whose lookup would find the copies of the next
outer pass first. When that move keeps the start of the other loop, F0 keeps
the record of a follow that it has already made up to the end packet of the
pass, since the copies it fetched are still valid and a steer at the
back-edge would drop them. It makes no new follow and does not wait at the
end lines in that time. A move to LE of the loop itself keeps that record in
the same way while the new end line lies at or before the last line in front
of the copies. Each later move to LE or LC of that loop judges it again, and
it ends once that line has left the buffer.

The lines of a followed pass must stay in the buffer up to its back-edge, and
the lines of the pass before must not crowd them out. F0 therefore marks, at
each follow, the last line in front of the followed pass. A packet in that
line pops no further, even when the lookup reads it from a later copy, as a
packet that crosses into the next line does. The lines that the buffer holds
at a follow, and the pair of end lines that the follow requests, belong to the
pass before and are spent once PA takes that back-edge. A pass that replays
its head from the loop buffer pops nothing, so spent lines can fill the buffer
while F0 still has to fetch the rest of the pass. When F0 finds no room for a
pair that it wants, it drops one or two spent head lines in the next cycle if
PA then reads the loop buffer, and the rest lines arrive in time. A loop
that F0 does not follow marks nothing, so the exit lines that it leaves at the
head of the buffer stay. A refill of a dead copy keeps the marks of its entry.

A pass can stop recording after F0 has requested its end lines, as the first
pass after the first move of a run does. F0 then goes back for the rest line
in the cycle after PA reports the first rest packet, which runs at least 4
packets before the end packet. It keeps the fetch-buffer lines up to the last
line that a follow would have requested, drops the lines after it, and counts
the steer as the follow of the next back-edge. That line must lie within the
first six lines of the buffer, and no other steer, refetch or taken branch may
be pending. Otherwise PA steers F0 to the rest line or the start line at the
back-edge. F0 takes that steer in the next cycle, below a moved boundary, and
empties the fetch buffer, because the packets of the head come from the loop
buffer and the lines it holds are the end and exit lines of the pass before.
Taken later, the steer keeps lines as for a moved boundary. A packet in the
steered lines waits for them rather than fetching again. A taken branch or a
setup drops the steer. The lines arrive in time when the head is at least 2
packets longer than the ITCM wait of the fetch. A rest that starts in the line
of the end packet needs neither the steer nor the hint, because PA pops no
line before the one it reads, so that line is still at the head of the fetch
buffer.

``backedge_timing``, ``loop_ls_move_far``, ``loop_ls_move_every``,
``loop_ls_move_inner``, ``loop_ls_move_outer_inner``, ``loop_ls_move_nested``,
``loop_ls_move_both``, ``loop_ls_move_inner_overflow``, ``loop_ls_move_slot31``,
``loop_ls_move_first_dma``, ``loop_ls_move_early_rest``, ``loop_le_move_rest``,
``loop_move_sweep``, ``loop_move_nested_pass``, ``loop_le_move_branch``,
``loop_return_*``, ``loop_overflow_*`` and the ITCM-write tests
(``itcm_redirect_resident``, ``loop_break_overlay``, ``loop_exit_dma_redirect``,
``halt_patch`` and others) check this with ``make test``.

Interrupt entry
---------------

When ``sy_ctrl`` prioritizes an interrupt, it asks ``sy_fetch`` for the
handler's vector line and holds the request while that interrupt stays chosen.
F0 reads the line into the side buffer ahead of program fetch, a PA refetch
and the fetch of a moved loop boundary. Only a control redirect or a taken-branch target goes first. Dispatch
decodes the handler's first packet from the side buffer, and the take waits for
a packet at a boundary and for the copy to have been present for two cycles,
because dispatch registers the handler packet's address sums and checks. The
handler's first packet enters EX1 in the cycle after the take, and F0 fetches
the lines after it from the ITCM.

The side buffer keeps the words it read until the take or until the request
ends (another interrupt is chosen, ISTP moves the entry to another line, or the
level, the enable or the run state drops). A DMA write to the vector line after the read is not seen
by that entry, as for a line in the fetch buffer. The read therefore waits only
for ITCM arbitration, which costs at most a merge cycle, one lost contention
and a second merge cycle. With the pin first high in cycle 0:

.. list-table::
   :header-rows: 1

   * - Event
     - No ITCM contention
     - Worst ITCM contention
   * - level prioritized, side-buffer request at F0
     - 2
     - 2
   * - ITCM grant
     - 2
     - 5
   * - copy present
     - 4
     - 7
   * - take
     - 5
     - 8
   * - handler's first packet in EX1
     - 6
     - 9

With a branch shadow the take waits for the last delay packet instead, which
commits by cycle 13, and the handler reaches EX1 by cycle 15. A move to ISTP
is illegal in a delay packet, so the copy read at prioritization stays valid
through the shadow. ``irq_entry_timing`` checks the uncontended figures exactly,
and ``irq_entry_contended`` checks the bound of 9 cycles while the DMA rewrites
the vector table (``make test``), where it measured 6 to 7 cycles on the
small, large and mid-span builds.

A RETE that re-arms a branch with EBD 3 makes the longest shadow, its own
three delay packets and three owed ones. A scalar load or store may sit in
the RETE packet and in positions 1 and 2 of both groups, and each holds EX1
for up to 3 cycles of bank wait (verification, DTCM grant bounds). A RETE
still in EX1 when the level is prioritized is pre-empted, so with the pin
first high in cycle 0 the latest one commits in cycle 1:

.. list-table::
   :header-rows: 1

   * - Event
     - No bank waits
     - Worst bank waits
   * - RETE commits, F0 requests the EPC lines
     - 1
     - 1
   * - delay packets 1, 2 and 3 of the RETE commit
     - 2, 3, 4
     - 5, 9, 13
   * - owed packets 1, 2 and 3 commit
     - 5, 6, 7
     - 14, 18, 22
   * - EBT in EX1, take
     - 9
     - 23
   * - handler's first packet in EX1
     - 10
     - 24

The worst case is 8 cycles over the interface's bound. The DTCM cannot favour
these accesses, because the DMA must be granted within 4 cycles. Partial DMA
beats back to back then hold a bank for 2 cycles in every 4, and a partial
scalar store needs 2 cycles as well, so four or five such stores in the
shadow run past cycle 16 under any arbitration. ``irq_rearm_shadow_loads``
measures up to 17 cycles on the small build and 18 on the large and mid-span
builds.

DMA writes into the ITCM delay the shadow through fetch instead. A RETE
target that loses the ITCM in the commit cycle waits behind the vector-line
read. With a merge cycle and a DMA grant ahead of each fetch, the EPC lines
are granted by cycle 6, the next two lines of the owed packets by 9 and EBT
by 12, so EBT reaches EX1 by cycle 16 and the handler by 17. Bank waits
overlap the fetch waits, and the total stays within the 24 cycles above.
``irq_rearm_itcm_dma`` measures up to 15 cycles on the small build and 17 on
the large and mid-span builds. Both misses are listed as known issues.

Trace signals
-------------

``sy_dsp`` declares the signals below for the testbench's commit monitor. No
port depends on them.

.. list-table::
   :header-rows: 1

   * - Signal
     - Contents
   * - ``trc_commit``
     - valid, sequence tag and address of the packet committed this cycle, and
       its op words as they left packet assembly (``trc_commit_ops``, ``ISSUE_W``
       words, op ``k`` of the packet in word ``k``, words past the packet's
       last op undefined)
   * - ``trc_exc``
     - valid, sequence tag, address and cause of an exception taken at the packet in EX1
   * - ``trc_irq``
     - valid, id and return address of an interrupt taken before the packet in EX1
   * - ``trc_sreg_wr``
     - every scalar register write port (``sreg_wr_t``)
   * - ``trc_pred_wr``
     - every predicate write port (``pred_wr_t``)
   * - ``trc_creg_wr``
     - control register writes by MVC
   * - ``trc_vreg_wr``, ``trc_lp_wr``, ``trc_acc_wr``
     - vector register, lane predicate and accumulator write ports
   * - ``trc_mem_wr``
     - DTCM writes granted to the scalar and vector sides, per bank
