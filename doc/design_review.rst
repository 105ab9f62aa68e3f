Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second review of the plan added
cases 10 to 15, and proposed changes to the architecture are reviewed the
same way from case 16 on. Every case below was fixed in the architecture or the
instruction set, or is marked otherwise. The last column names the test or run
that covers it, or says that none exists yet. Cases 19, 21 and 24 to 31
concern the DMA release of the loop buffer and the stale marks of the fetch
buffer, which the ITCM write rule of cases 37 and 38 replaced, and their tests
now run against that rule.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A branch commits and an irq rises. A delay packet holds a vector op while the queue is full behind a strided load that sits on one bank for 128 cycles, or it holds a SYNC. Delay packets cannot be pre-empted, so entry takes over 100 cycles.
     - high
     - SYNC in a delay packet is an illegal packet. A branch packet commits only with at least 4 free queue entries and its delay packets in the front end, and waits pre-emptibly in EX1 until then.
     - ``irq_latency`` (worst case with a full queue of one-bank strided loads behind a branch), ``illegal`` (SYNC in a delay packet)
   * - 2
     - The DMA streams narrow writes to the bank that the branch packet and two delay packets load from, so each scalar access waits 3 cycles and entry reaches 18 to 21 cycles. A 128-bit DMA beat into a 256-bit ITCM line was itself a read-modify-write.
     - high
     - The ITCM is built from 128-bit columns, the small build's DMA writes per-bank words, a scalar bank wait is bounded at 3 cycles, and the handler's first line is fetched into a side buffer at prioritization.
     - ``irq_latency`` (narrow DMA writes into the bank of the delay packets' loads); both bounds are asserted in every test, stressed by ``dv/unit/dtcm`` and proved by induction with ``make formal`` at two and four banks, under full and under any core load. The same waits in the delay packets of a RETE that re-arms a branch and of the re-armed branch (``irq_rearm_dma_latency``) take entry to 19 cycles, which is listed as a known issue
   * - 3
     - ``nmi_i`` stays high past entry, so the NMI is taken again, NRP is overwritten and the handler livelocks. An NMI inside an irq handler copies GIE=0 over the saved enable, so the program resumes with interrupts off.
     - high
     - An NMI-active bit blocks the NMI until RETN, and irq, NMI and exception each save and restore their own enable.
     - ``nmi_hold``, ``irq_nesting``, ``exceptions_nested``
   * - 4
     - An irq pre-empts packet 8 of a 20-packet body on its first pass after packets 9 and 10 were captured, so they are captured twice. A count decremented in EX1 while PA had already chosen the next back-edge runs a one-packet body one extra time.
     - high
     - PA owns the loop state, decides and decrements, tags each packet, and every flush reloads PA from the committed state.
     - ``loop_irq_last``, ``halt_step_loop``, ``irq_random_vector``
   * - 5
     - A one-packet body at the minimum setup distance bubbles because the buffer was read in F0 and the setup committed after the first body packets passed capture. The first back-edge after a return refetched. After a DMA overlay with the same loop addresses the buffer replayed old code.
     - high
     - Setups are pre-decoded in PA, the buffer is read in PA with pass-through, F0 follows the back-edge when the buffer lacks the body, and DMA writes to the ITCM invalidate the buffer.
     - ``backedge_timing`` (one-packet and nested bodies at the minimum setup distance, after a return from a handler that used loops, after an ITCM overlay), ``loop_return_edges``, ``loop_return_nested`` and ``loop_return_exc`` (returns from interrupts, nested interrupts and exceptions into the last passes of nested loops, every back-edge timed)
   * - 6
     - A packet with an AXI store and a vector op waits for a full queue, the store goes out, an irq pre-empts the packet and it re-executes after return, so the peripheral sees two writes.
     - medium
     - The AXI request goes out only in the cycle in which the packet could otherwise commit, and the packet is not pre-empted from then on.
     - ``axi_once`` (accesses counted at the slave)
   * - 7
     - An irq handler that uses the MAC cannot restore the 48-bit partial sums of an interrupted FIR.
     - medium
     - Raw slice moves between accumulators and vector registers, moves between lane predicates and vector registers, and a documented save sequence.
     - ``irq_random_vector`` (handlers use VALU, VMAC and loops and save what they use; results equal to an uninterrupted run)
   * - 8
     - ``{[p1] ADD r4; [!p1] SUB r4; ST r4.new}`` picks one producer at decode, so one value of ``p1`` stores the old ``r4``.
     - low
     - Decode forms the candidate vector and EX1 selects the producer that passed its guard.
     - ``dotnew`` (both predicate values), ``dotnew_off``
   * - 9
     - The small-build FIR needs 19 of 16 vector registers, and the accumulator-rotation form needs a 512-packet body. No op starts a new sum.
     - medium
     - Overwrite variants of every MAC form and a clearing move-out, and both FIR schedules written in the ISA document before coding (taps streamed on the small build).
     - ``fir`` and ``fir_dma`` on every build, with the MAC-busy targets checked
   * - 10
     - LOOP0's count is 1 and packet S sets it to 16. S+1 commits its tag with the old count, an irq pre-empts S+2, and the reload gives count 1, so the body runs once.
     - high
     - A packet commits only the loop fields it changed itself.
     - ``loop_count_irq``
   * - 11
     - A move to a loop register reloads the capture pointer and counts under packets that are not flushed, so the next pass replays wrong packets or an inner loop runs one extra iteration.
     - high
     - A move updates only the written field in PA and invalidates the buffer if a start or end changed.
     - ``loop_mvc_capture``, ``loop_mvc_late``
   * - 12
     - ``[p0] LOOP0`` over body A followed by ``[!p0] LOOP0`` over body B. With ``p0`` true the pre-decoded second setup replaces A's range, so A runs once.
     - medium
     - A pre-decoded setup is provisional until its guard passes in EX1 and is dropped otherwise.
     - ``loop_guarded_setup``
   * - 13
     - A scalar load in the third delay packet commits in cycle 13, waits 3 cycles for its bank and lands in cycle 18, so a handler reading it could only start in cycle 19.
     - high
     - A scalar load or store in the third delay packet is an illegal packet, and the handler's first packet waits for in-flight loads.
     - ``illegal`` (LD in the third delay packet), ``delay_slot_sls``, ``irq_latency``
   * - 14
     - An exception in a delay packet of a taken branch returns to the delay packet, but the branch is lost and execution falls through.
     - medium
     - EBT and EBD save the pending branch at exception entry, and RETE re-arms it.
     - ``delay_exception``
   * - 15
     - The core is reset alone with an AXI read outstanding, and the old response is taken for the first new access.
     - medium
     - The interface specification requires both AXI peers to be reset with the core, and the master asserts that no response arrives without an outstanding request.
     - ``reset_axi_outstanding`` (core and slave reset together with a read outstanding), and the assertion in the scalar load-store unit that no response arrives without a request
   * - 16
     - Proposed change: a BR target reaches fetch from a register one cycle after the BR commits. The first delay packet raises an exception in that next cycle, so the registered target and the exception entry reach F0 together, and the target can win and skip the handler.
     - high
     - Required before the change is taken: a flush in the cycle after a BR commits cancels the pending target at F0. The target is kept only in EBT, and RETE re-arms it.
     - ``br_delay_exception`` (faults in the first and second delay packets of BR, BR with a ``.new`` target and B)
   * - 17
     - Reviewed after it was built: a DMA write to a line held in the side buffer marks it stale and has it fetched again before the handler's first packet leaves PA. A DMA that writes the vector line back to back (FIXED bursts, one beat a cycle) makes every refetch stale again, so interrupt entry has no bound.
     - high
     - The side buffer keeps the words it read until the take or the end of the request, as the fetch buffer keeps a line, and drops them when the request ends. Its read goes ahead of a PA refetch at F0, so it waits only for ITCM arbitration and the handler reaches EX1 by cycle 9 without a shadow.
     - ``irq_entry_fixed_dma`` (FIXED bursts one beat a cycle into the vector line, full and narrow beats), ``irq_vector_rewrite``, ``irq_entry_contended`` (vector lines rewritten once, and one line twelve times in single beats)
   * - 18
     - Proposed change: a move to LE keeps the loop buffer. After LE moves to an earlier packet, the last pass falls through to a packet whose line the fetch buffer no longer holds, because it holds the lines after the old end, so the exit waits for a refetch.
     - medium
     - After a held body falls through, packet assembly reads the packets that followed the end packet in the trace from the slots after it while they match the address. A move to an earlier end that lies before the last line taken from the fetch buffer drops the buffer if a branch has landed in the trace since it started.
     - ``loop_le_move_exit`` (LE0 and LE1 moved earlier and later in the second pass, nested loops, every back-edge and exit timed)
   * - 19
     - Proposed change: a DMA write drops the loop buffer only on a hit. A write to a body line that the fetch buffer holds but that is not captured yet is no hit, so the old words are captured and replayed until the loop ends.
     - low
     - A write also drops the buffer when its line lies from the line of LS to the line after that of LE of a loop with a count above 0.
     - ``loop_capture_dma_stale``
   * - 20
     - Proposed change: the exit reads the trace after an earlier end. A taken branch in an earlier pass leaves a gap in the trace, the slot after the new end holds another packet, and the exit waits for a refetch.
     - medium
     - A branch that lands inside a loop body marks the trace, and a move to an earlier end before the fetch line mark then drops the buffer as before.
     - ``loop_exit_trace_gap``
   * - 21
     - Proposed change: the exit reads the trace after an earlier end. The packets past the new end are released, so a DMA write to their lines would not be a hit, and the exit would read their old words.
     - medium
     - The DMA test compares the line with every packet the loop buffer holds, released or not, so such a write drops the buffer.
     - ``loop_exit_dma_stale``
   * - 22
     - Proposed change, case 17's fix: an irq is prioritized in cycle 2 during a branch shadow whose delay packets wait on scalar bank conflicts, and a MVC to ISTP in the third delay packet commits in cycle 13. The side-buffer copy is dropped and read again with the new ISTP, so the handler reaches EX1 in cycle 18, or 21 with ITCM contention.
     - medium
     - A move to ISTP in a delay packet is an illegal packet.
     - ``illegal`` (a move to ISTP in the second delay packet), ``irq_istp_shadow`` (a move to ISTP in the third delay packet after the interrupt is prioritized)
   * - 23
     - Proposed change: a branch packet commits once the lines that its second and third delay packets occupy are in the fetch buffer. The review found no fault. After it was built, a B seven one-op packets after a redirect to a line start, with its second and third delay packets in the second line of the fetch pair, commits at once on the large and mid-span builds, but its third delay packet reaches EX1 one cycle late.
     - low
     - The fetch buffer held the line twice, the kept copy with its data and the target copy still in fetch, and the third delay packet waited for the copy followed by its next line. A packet that lies inside one line now takes a copy whose data is present when no such copy has its data yet.
     - ``branch_after_hold`` (case vld_4_1), ``branch_redirect_timing``, ``branch_delay_lines``
   * - 24
     - Proposed change: a fetch-buffer line written by the DMA counts as absent for the branch commit rule until it is fetched again. Nothing asks for that fetch while the branch waits in EX1, and a DMA that writes the line back to back marks it again, so a branch whose delay packets lie in the line waits for ever.
     - high
     - The branch commit rule is unchanged. Delay packets run the words they read and are never captured from a written line.
     - ``branch_delay_dma_line`` (outside loops and in a first pass, with single writes and a FIXED stream into the delay packets' line)
   * - 25
     - Proposed change: a packet captured from a written line is fetched again. A refetch decided in the cycle in which its branch commits delays the delay packets, so interrupt entry after the shadow takes 19 to 22 cycles against 16.
     - high
     - A delay packet is exempt from the refetch by its position after the branch packet, whether the branch has committed or not.
     - ``irq_shadow_dma_line`` (interrupts around a branch shadow in a first pass while the DMA rewrites the delay packets' line)
   * - 26
     - Proposed change, as case 25: the packet after a branch shadow is fetched again from a written line, and interrupt entry waits for it, which also breaks the bound of 16 cycles.
     - high
     - The packet after the shadow is exempt and runs the words it read.
     - ``irq_shadow_dma_line``
   * - 27
     - Proposed change, as case 25: the refetch releases the loop buffer and restarts capture, so the first pass runs past its 33rd distinct packet without the loop-overflow exception.
     - medium
     - An exempt packet is not captured and leaves its slot empty, so the slot count of the pass is kept. A DMA write into a live loop's lines still restarts capture and moves the exception a pass late, which remains a known issue.
     - ``loop_overflow_dma``
   * - 28
     - Proposed change: the write marks of the fetch buffer are taken over by a loop setup. A loop armed by moves to LS, LE and LC never takes them over, so it replays the old words of a written line.
     - low
     - A move to LC, LS or LE takes the marks over for its loop, as a setup does.
     - ``loop_mvc_dma_new``, ``loop_setup_after_dma`` (a block armed by moves)
   * - 29
     - Found by the proof of the vector bank bound and then proposed as a change: a vector bank beat was granted all its banks or none. DMA words of one partial-strobe beat a cycle take a bank of the blocked beat and leave a merge cycle there, so some bank of the beat is always busy and a vector load waits for as long as the stream runs. The review of the per-bank grant found no fault in the ten cases it worked.
     - high
     - Each bank of a vector beat is granted on its own under the rules of that bank, and the beat completes with its last bank. A beat waits at most 3 cycles after the last cycle in which a scalar request asked for one of its banks.
     - ``vls_dma_partial`` (unaligned vector loads against a stream of one partial beat a cycle), the vbank tasks of ``make formal``, and the bank-bound checker in every simulation
   * - 30
     - Proposed change: a DMA release of the loop buffer keeps the capture pointer so that the overflow count runs on. The count follows the packets in the order they run, so a body that branches back inside itself counts a packet twice, and one that skips packets counts too few, with or without a DMA write. A 24-packet body that revisits 22 packets takes the loop-overflow exception without cause.
     - medium
     - The instruction set now counts slots of a pass in execution order, as the loop buffer does (case 46). A count of distinct packets would need every packet compared with the 32 held addresses in packet assembly, whose path is already the worst of the small build, while the buffer records a trace and checks only the slot it reads. For a body with no taken branch inside it, the usual form of a hardware loop, both counts give its packet count, and a body that branches inside itself replays correctly because each slot is checked against the pc and a mismatch reads from fetch.
     - ``loop_overflow_revisit``, ``loop_overflow_branch``, ``loop_overflow_dma_gap``, ``loop_overflow_dma_revisit``
   * - 31
     - Proposed change, as case 30: body packets after the release move the pointer but are not captured until the next back-edge. That window outlives the loop it was opened in, so a loop armed again by a move to LC0, or to LE0 and LC0, skips the refetch of a written line.
     - medium
     - The window also ends at a fall-through out of every body, a flush, and a setup or loop-register move that leaves the front end or commits.
     - ``loop_rearm_dma_new``, ``loop_overflow_dma_later``, ``loop_overflow_dma_sweep``, ``loop_overflow_dma_nested``, ``loop_overflow_setup_dma``, ``loop_overflow_dma``
   * - 32
     - Proposed change: the strided byte addresses are registered as a bank position, a carry and two row parts, and the row parts are added in the address cycle. In the small build the oldest-byte search covers only 16 bytes, so the row add (11 bits) becomes the later input of the row compare, and the plan timed only the large unit.
     - medium
     - Measured before the change was taken. The first form, with the row parts registered once per term, put the row add on the worst address-cycle path of the large unit (-229.0 ps by the ideal clock). The built form registers the row parts per byte and sums the position of each byte in both slots ahead of the slot choice, and its worst address-cycle path starts at a bank bit again, as before the change (-65.1 ps against -68.8 ps). In the small build whole the row add does reach the selected bytes, as the case says, and their worst slack falls from 392.7 ps to 74.0 ps by the ideal clock, still met. The same run shows its expansion endpoints worse from the queue read pointer (-92.6 ps against -13.5 ps), which is listed as a known issue.
     - ``make build/synth/large/sy_vlsu/run.ok`` and ``make build/synth/small/sy_dsp/run.ok`` before and after the change
   * - 33
     - Proposed change, as case 32: the worked strided store (half elements from 0x4 with stride -6 on the large build) was given 2 beats ending in t+3. Every bank word it writes is partial, and the next row of banks 0 and 8 to 15 lies in the same bank, so the merge cycle holds the second beat until t+4.
     - low
     - The worked case was wrong and the design is not affected, because the merge cycle lies in the DTCM. The op finishes in t+4, before and after the change.
     - No test checks the exact cycle count of a strided store, which is listed as a known issue. The lockstep run of case 34 shows the count unchanged by the split.
   * - 34
     - Proposed change, as case 32: every latency and bound rests on the claim that each bank request, write-back and ``ready_o`` keeps its cycle, and the planned tests see results and upper bounds only. An extra address cycle would stay under the packet bound and pass every result check.
     - low
     - The unit before and after the change was run in lockstep, both copies driven by the random traffic of the DTCM testbench (contiguous and strided packets of every element size and stride class, DMA and scalar contention on the banks), and every output that the DTCM or the register file reads was compared in every cycle. The run needs the previous RTL beside the new, so it was run by hand and not kept. The same comparison as a bounded proof at the drain proof size reached 3 of its 22 cycles in 25 minutes and gives no result. The expansion also asserts in every simulation that the row and position of each byte equal its full address.
     - Lockstep with no difference over 21,049 cycles on the small build, 44,477 on the large and 28,850 on the mid-span build, of which 4,440, 15,741 and 8,575 held strided beats. The assertion ``byte_address_split`` in every test.
   * - 35
     - Proposed change, as case 32: the register counts of the split were given wrong for the small build and the growth as about 60% on every build.
     - low
     - The built form holds per byte the position, two carry bits (three terms meet below the row boundary) and two row parts: 464 bits on the small build against 256 before, 1,856 on the mid-span against 1,088, and 3,840 on the large against 2,304. Synthesis merges the row copies of one term, and the large unit holds 8,288 registers against 9,267 before the change.
     - ``make build/synth/large/sy_vlsu/run.ok`` (register count in its results)
   * - 36
     - Proposed change: the MAC multiplier select of VMACS and VMACB moves from the issue stage into the VR operand logic of the MAC, with no register moved. The review found no functional fault in the cases it worked (VMACS, VMACB and VMAC back to back on one accumulator, each after a write to its ``vb``, ``.new`` lane numbers, a load-store stall in the issue cycle, SYNC on a VMOVA result, flush, interrupt entry and reset with MAC ops in flight). The plan would close the setup miss of the issue stage on that block's layout alone, which no longer holds the path, while the MAC is laid out only with 128-bit vectors, where the select has 8 lanes instead of 64.
     - low
     - The full-size runs were added: synthesis of the large MAC with the worst paths from ``scalar_i`` and ``b_i`` to its V1 registers, synthesis of the large ``sy_vissue``, the layout and both equivalence steps of the MAC with 128-bit vectors beside those of the issue stage, the old and new RTL of ``sy_vissue`` proved equal with 128-bit, 256-bit and 512-bit vectors, and the old RTL proved against the netlist of the new one at full size. The small build whole was synthesized before and after the change. The netlists differ, so its layout of an earlier commit is no longer taken for this RTL.
     - ``make build/synth/large/sy_vmac/run.ok``, ``make build/synth/large/sy_vissue/run.ok``, ``make build/pnr/large-v128/sy_vmac/flow.ok``, ``make build/equiv/large-v128/sy_vmac/equiv.ok``, ``make build/equiv/large/sy_vissue_stage/equiv.ok``, ``make build/synth/small/sy_dsp/run.ok``, the equivalence of the old and new ``sy_vissue`` through their netlists, and ``vmac``, ``fir``, ``fir_dma`` and the kernel tests
   * - 37
     - Proposed change, the ITCM write rule without write marks: a poll loop keeps lines L and L+1 in the fetch buffer, the DMA writes L+1 and responds, and a taken ``B X`` into L+1 finds the resident copy and runs the old words after a redirect that followed the write. An overlay of a loop that fell through is recorded from resident copies in the same way.
     - high
     - A DMA write marks every fetch-buffer copy of its line, one still in F1 included. The copy serves the delay packets and dies when the branch lands in PA. F0 reads a dead copy again into its own entry when it is free, so branch timing is kept.
     - ``itcm_redirect_resident``, ``loop_overlay_rearm``, ``loop_exit_line_dma``
   * - 38
     - Proposed change: the exit after an earlier LE reads released slots. A branch in a later pass is a redirect after the DMA wrote those packets, and the exit still runs the recorded words.
     - medium
     - An entry that no committed live loop covers is released. Only the exit reads it, and the next redirect drops it.
     - ``loop_exit_dma_redirect``, ``loop_exit_dma_stale``
   * - 39
     - Proposed change: a branch in a later pass moves a recorded packet to another slot, so it is fetched with the new words while it stays recorded at its old slot with the old words, against the rule as first written.
     - medium
     - The instruction set now keeps the recorded words only for a packet that a pass reaches at the slot where it was recorded. No RTL change.
     - ``loop_dma_branch_slot``
   * - 40
     - Proposed change: the slot count after an interrupt is not defined by architectural state. A handler that runs its own loop moves the count of the resumed pass, so an overflowing body can escape the exception or a legal one can take it.
     - medium
     - After a return into a live body, and after a move to LS, the pass records nothing and raises no overflow until the next back-edge of the outermost live loop. A halt keeps the capture position of the oldest packet it discards.
     - ``loop_overflow_irq_loops``, ``irq_return_loop_dma``, ``halt_patch``, ``loop_return_edges``, ``loop_return_nested``, ``loop_return_exc``
   * - 41
     - Proposed change: a move to LS 3 packets before the end needs its register value at the ITCM request in the cycle it is read, the path declined for BR at 425 MHz, so the back-edge costs a cycle when the new start is in neither buffer.
     - medium
     - A move to LS must come 4 packets before the end packet (7 since case 48), and the model flags a shorter distance. F0 fetches the new start a cycle after the commit, below the side-buffer read.
     - ``loop_ls_move`` (3 packets, flagged), ``loop_ls_move_far``, ``irq_entry_contended``, ``loop_ls_move_contended`` (see case 48)
   * - 42
     - Proposed change: keeping the loop buffer across a move to an earlier LE after a branch landed in the body brings back the exit wait of case 20.
     - medium
     - The buffer is kept, and F0 fetches the lines after the new end when they lie before the fetch stream mark, so the back-edge and the exit take no cycle. A move in the last pass 3 packets before the new end can still cost a cycle at the exit (known issues).
     - ``loop_le_move_branch``, ``loop_exit_trace_gap``, ``loop_le_move_exit``
   * - 43
     - Proposed change: a move to LC of 0 releases nothing, so a setup at the same addresses after a DMA overlay replays the old recording.
     - low
     - A loop whose count becomes 0 by any means releases its recorded packets, since cover is judged from the committed LC.
     - ``loop_break_overlay``
   * - 44
     - Proposed change: a packet can mix old and new words, within one copy (two DMA beats into one line) or across two reads, and the vector-line rule covered only the handler's first packet.
     - low
     - The rule holds per 128-bit ITCM word, and every packet of the vector line runs old or new words until the first redirect after entry. No RTL change.
     - ``itcm_torn_packet``, ``irq_vector_rewrite``
   * - 45
     - Proposed change: leaving a halt is not a redirect, so a debugger's patch at the halted packet may never be seen.
     - low
     - Leaving a halt is a redirect. The flush empties the fetch buffer, and the loop buffer keeps only what a live loop covers.
     - ``halt_patch``
   * - 46
     - Proposed change: the exception table counts captured packets while the rule counts slots of a pass, and a setup with count 0 records nothing in its single pass.
     - low
     - The table counts the 33rd slot of a pass, and a setup with count 0 runs in packet assembly as a loop with count 1.
     - ``loop_overflow_count0``, ``loop_overflow_paths``, ``loop_overflow_revisit``, ``loop_overflow_branch``, ``loop_overflow_dma_gap``, ``loop_overflow_dma_revisit``
   * - 47
     - The review of this change also worked sixteen cases without a fault, among them an overlay set up again after a branch, writes into a running inner loop and after LE, a move to LS with an interrupt before the end packet, full vector queues around a move, nested bodies of exactly 32 slots and reset in mid-loop with a DMA burst outstanding.
     - none
     - No fault found.
     - the tests named in cases 37 to 46
   * - 48
     - Found after case 41 was built: a move to LS 4 packets before the end sends F0 to a start in neither buffer while the DMA holds its turn on the ITCM bank. The fetch waits its turn (up to 3 cycles), and the first back-edge loses those cycles. Giving the fetch priority would break the DMA's proved wait of 2 cycles.
     - medium
     - A move to LS must come 7 packets before the end packet it affects (4 plus the fetch's wait of 3 cycles), and the model flags a shorter distance. The arbiter is unchanged.
     - ``loop_ls_move_seven`` (moves to LS0 and LS1 at 7 packets, the new start in the loop buffer, ahead of the old start and in neither buffer, with and without DMA writes on the ITCM banks, every back-edge timed), ``loop_ls_move_contended`` and ``loop_ls_move_far`` (shorter moves, flagged)
   * - 49
     - Proposed change: the loop overflow travels apart from the packet exception, and the overflow packet is held by the same gate that holds a colliding packet. If that gate also holds the misaligned check of the load-store op, a 33rd-slot packet with a misaligned load still reports loop overflow with EADDR 0.
     - high
     - The gate holds only side effects (DTCM and AXI requests, vector capture, commit). Every fault flag of the packet is formed from its ops and guards, so the order illegal, collision, misaligned, loop overflow, bus error holds.
     - ``loop_overflow_priority``, ``loop_overflow_holds`` (misaligned load to an AXI address, failing guard)
   * - 50
     - Proposed change: an overflow packet keeps its ops, so a branch, SYNC or vector op in it can meet the EX1 holds (branch commit rule, SYNC wait, full vector queue), and the overflow would be raised late or, if packet assembly stopped on the flag, never.
     - medium
     - A fault of the packet is taken in its first EX1 cycle whatever the holds, as the packet exception is, and packet assembly does not stop on the overflow flag.
     - ``loop_overflow_holds`` (B, BR, SYNC and vector ops behind a full queue, each with and without a pending irq)
   * - 51
     - Proposed change: every consumer of the packet exception (interrupt and halt arbitration, double fault, EBT and EBD capture, the exception trace, the front-end flush) must see the overflow, or an irq pending at the 33rd packet is taken in its place.
     - low
     - One fault signal of the packet feeds every consumer, and the overflow joins it.
     - ``loop_overflow_holds`` (pending irq, first delay packet, double fault in the handler), ``loop_overflow_irq_loops``
   * - 52
     - Proposed change: the core's registers reset on a clock edge and rst_ni masks the AXI handshakes. Masking the inputs too feeds an edge between clock edges into logic that runs on for two more edges, and a DMA beat sampled in a mixed state can be written into a row that no write targets.
     - high
     - Only outputs are masked. The inputs are sampled as usual until the core's reset edge, and a peer reset with the core must keep its outputs synchronous into its reset (interface, Reset).
     - ``reset_mid_write``, ``reset_traffic`` with the macro input checker of the testbench
   * - 53
     - Proposed change: a core reset formed as the OR of the asynchronous reset and a sampled copy follows rst_ni asynchronously for two edges after release, so a reset asserted again one or two cycles after release, or a short pulse, clears registers between edges or in part.
     - high
     - The core reset is a plain two-flop synchronizer of rst_ni without asynchronous clear, which asserts and releases only on clock edges. A separate flop with asynchronous clear masks the outputs at once and lifts with the core reset.
     - ``reset_twice``
   * - 54
     - Proposed change: after the core's reset edge the request registers are cleared through the reset tree and their clear arcs, which timing analysis does not time, so a late clear could reach a macro inside its setup window at the next edge.
     - high
     - The RAM wrapper gates each macro's enable and write enable with the core reset as data, a path from the synchronizer's flop that synthesis and layout time like any other.
     - ``make synth``, ``make pnr`` (the path is timed); ``reset_mid_write``
   * - 55
     - Proposed change: if rst_ni falls in the window of the synchronizer's first flop, the core enters reset at the third edge, not the second.
     - medium
     - The interface gives the second or third rising edge after rst_ni falls, and every bound after a reset allows three.
     - ``reset_mid_write`` (offsets across the cycle)
   * - 56
     - Proposed change: exc_cause_o and irq_ack_id_o are not masked, so exc_cause_o can change with no exc_valid_o pulse between the fall of rst_ni and the core's reset edge.
     - low
     - Both are masked to 0 with the other outputs.
     - the reset checks of ``tb_port_checks`` in every reset test
   * - 57
     - Proposed change: at power-on the core holds random state for up to two clocked edges, during which the TCM requests are random.
     - low
     - The interface says so and that the TCM contents are undefined at power-on. The testbench loads the TCMs after reset.
     - ``random_init_fir``, ``random_init_salu``
   * - 58
     - Proposed change: the core's reset now needs a running clock while rst_ni is low.
     - low
     - The interface says so.
     - none (interface text)
   * - 59
     - Proposed change, a steer of F0 to the unrecorded rest of a body at the back-edge after a move to LS that keeps the start: with the move in the first or second packet the head runs out before the steered line arrives behind the DMA, and the miss refetches and flushes that line, so the pass loses 3 to 6 cycles.
     - medium
     - A packet in the lines of a waiting steer waits for them instead of refetching. The remaining wait of 1 or 2 cycles with a head of 3 or 4 packets is a known issue.
     - ``loop_ls_move_every`` (move 7 packets before the end, with and without DMA writes); no test of the residual with the move in the first two packets
   * - 60
     - Proposed change: an inner setup in the unrecorded outer tail, and a move to LE after the first unrecorded packet, cleared the record of that packet, so the next pass refetched it.
     - medium
     - Only the end packet of the moved loop, a setup of that loop and a setup outside its body end the record, and the steer is judged at the back-edge whether or not the restart has ended.
     - ``loop_ls_move_nested``, ``loop_ls_le_move``
   * - 61
     - Proposed change: the steer kept the three lines at the head of the fetch buffer, which are the end line and exit lines of the pass before, so a moved boundary later in the next pass dropped the steered lines.
     - medium
     - The steer taken in the cycle after the back-edge empties the fetch buffer. A moved boundary wins over a waiting steer, which is then dropped (known issue).
     - ``loop_ls_move_seven``, ``loop_ls_move_nested``
   * - 62
     - A halt inside the pass after a move to LS ended that pass, so the resumed packets were recorded where the instruction set records nothing until the next back-edge.
     - high
     - The capture position kept across a halt includes the restart and the record of the first unrecorded packet.
     - ``loop_ls_move_halt``
   * - 63
     - A packet that ran after a committed move to LS could take the 33rd slot, because it left PA before the commit, and raised the loop-overflow exception.
     - high
     - A packet past the last slot waits in PA while a loop-register move is in flight. The two packets that leave PA before the commit are still recorded (known issue).
     - ``loop_ls_move_overflow``
   * - 64
     - The review of this change also worked about thirty cases without a fault, among them interrupts and exceptions in either pass, returns into the head, taken branches in the head, the last pass and the one before it, moves to LC, two moves to LS in one pass and DMA writes into the tail before and after the steer.
     - none
     - No fault found.
     - ``loop_ls_move_every``, ``loop_ls_move_exit_branch``, ``loop_ls_move_top``
   * - 65
     - Proposed change, body compares modulo ``ITCM_BYTES``: the move to an earlier LE ranked the new end against the fetch stream mark by the wrap of the moving loop's own body, so a nested pair with only the outer body across the top (LOOP1 0x7fd0 to 0x0020, MVC LE0 = 0x7fec) and an earlier LE that unwraps a body (0x7fd0 to 0x0010, new LE 0x7fe8) got no steer, and their exits refetched.
     - medium
     - Both lines are ranked in the order of the pass of the outermost live loop, from its start line (the start before a move while a moved start waits), and a mark in the gap of the body gives no steer.
     - ``loop_le_move_top``
   * - 66
     - Proposed change: while a moved start waits, the in-body test used the old start with the wrap of the new registers, so a move to LS that unwraps or wraps the body put no address or every address in the body.
     - medium
     - The wrap is judged from the same start that the test compares against, which is the old one while the moved start waits. The test of this case still lost 3 cycles in the pass of the move, because the loop buffer judged cover from the new LS at once and released the packets still to run, so nothing is released while that pass runs against the old start.
     - ``loop_ls_move_wrap``
   * - 67
     - Proposed change: a return to exactly LS of a live body (an interrupt taken at the start packet) counted as into the body and as a start still ahead, so F0 would not follow the back-edge of the unrecorded pass.
     - medium
     - No change: a return into a live body makes the loop not fresh, so F0 follows the back-edge.
     - ``loop_return_top``
   * - 68
     - Proposed change: a linear body reached across the top (LOOPI at 0x7ff0 with its body from 0x0000, a return to 0x7ff8) is not fresh, so F0 follows a back-edge whose start the pass records.
     - low
     - Not changed, because the follow costs only fetch bandwidth and no lost cycle was shown, and the rule for linear bodies stays as before.
     - ``loop_return_top`` (return to 0x08 below the top before a body at address 0)
   * - 69
     - The review of this change also worked 21 cases without a fault, among them the three placements of a 12-packet body near the top, a 33-packet body across the top, nested pairs with either or both bodies across the top, returns and B targets on both sides of the top, moves to LE that wrap or unwrap a held body, LE equal to LS at the top and at 0, a body of ``ITCM_BYTES``/4 packets, provisional setups over a wrapped body and a packet that spans the top.
     - none
     - No fault found.
     - ``loop_body_top``, ``loop_overflow_top``, ``loop_ls_move_top``, ``loop_itcm_top``
   * - 70
     - Proposed change, F0 follows every back-edge of a pass that runs from fetch: an inner loop in the unrecorded part of an outer pass was to be recorded at the capture pointer and counted, so a 46-packet outer body that moves LS1 in its 26th packet and sets up an 8-packet inner loop after it raised loop overflow, where the instruction set raises none until the next outer back-edge.
     - high
     - Such an inner loop captures only while a slot is free and never raises loop overflow.
     - ``loop_ls_move_inner_overflow``
   * - 71
     - Proposed change: one register held the rest line for both loops, so when both moved LS in every pass the inner moves overwrote the outer line and every outer back-edge refetched, 2 to 5 cycles.
     - medium
     - Each loop keeps its own rest record.
     - ``loop_ls_move_both``
   * - 72
     - Proposed change: with both loops ending on one packet or one line, F0 went on to the exit lines at the last inner pass and never followed the outer back-edge, and an inner setup cleared the outer loop's rest hint, so every outer back-edge waited for a steer under a DMA wait.
     - medium
     - A rest hint is cleared only by a setup of its own loop, and following one loop drops the follow record of the other. The proposed follow of the outer loop at the inner release broke returns into nested bodies and was not taken.
     - ``loop_ls_move_both`` (one end packet, one end line, with and without DMA writes)
   * - 73
     - Proposed change: F0 waited at the end line of the followed pass without the line after it, so a legal MVC to LC that ends the loop early, or a move to a later LE, refetched at the exit, 1 to 4 cycles.
     - medium
     - F0 waits only once it has requested the line after the end packet's line as well.
     - ``loop_ls_move_lc_exit``
   * - 74
     - Proposed change: the wait of F0 for PA's back-edge survived a taken branch out of a live loop, so F0 fetched nothing after the target lines and every later line was refetched.
     - medium
     - A branch target, a redirect, a refetch and a steer clear the wait, and a taken branch out of the body ends the rest hint.
     - ``loop_ls_move_branch_out``
   * - 75
     - Proposed change: in the part of a moved pass that replays the old recording, an inner start was to take the standing capture pointer, so a loop that moves LS in every other pass overwrote its own head and lost cycles every two passes.
     - medium
     - The inner start takes the slot that the replay has reached, and the capture pointer counts the outer packets of a pass that records nothing.
     - ``loop_ls_move_alternate``
   * - 76
     - Proposed change: the first back-edge after the first move of a run, with the move in the first or second packet, got the steer to the rest a cycle after the back-edge, so with the DMA holding the ITCM bank the pass waited 1 or 2 cycles, and again after every interrupt return.
     - medium
     - PA reports the first unrecorded packet of a pass, and when F0 has not followed that loop and holds the line after the end line, F0 keeps its lines up to that line, drops those after it and fetches the rest line as the follow of the next back-edge (rows 81 to 84). A move to a later LE in the same pass still ends that record (known issue).
     - ``loop_ls_move_first_dma``, ``loop_move_sweep``
   * - 77
     - Proposed change: a packet past slot 31 still waited for a guarded move to LS in flight, so a 40-packet pass with the guarded move in its 31st or 32nd packet took 41 or 42 cycles.
     - low
     - Not changed: letting the packet go with an overflow flag that EX1 resolves would be sound, but it needs the distance to the move in the packet, a history of committed guarded moves in ``sy_ctrl`` and a path from the EX1 commit into the EX1 packet register, so the wait is kept (known issue).
     - ``loop_ls_move_slot31``
   * - 78
     - The plan's figures for the nested case with the move in the outer first packet named the wrong first unrecorded packet and the wrong steered line.
     - low
     - None in the design. The first unrecorded packet is the third after the move, and its line is the rest line.
     - ``loop_ls_move_outer_inner``
   * - 79
     - Proposed change: after a halt inside the unrecorded rest, the rest line could point to a later line for one back-edge.
     - low
     - No change: the rest record is part of the capture position that a halt keeps.
     - ``loop_ls_move_halt_rest``
   * - 80
     - The review of this change also worked about twenty cases without a fault, among them both nested cases with their expected cycle counts, a single loop moving LS in every pass, bodies of 1 to 4 packets, the last pass and its exit, counts reloaded by an inner setup, interrupts, exceptions, halts and steps in a followed pass, taken branches in the body and around the end packet, DMA waits at a follow, moves to another start, the slot-31 rule with unguarded moves, the ITCM write rule and the fetch-buffer budget of a followed pass.
     - none
     - No fault found.
     - ``loop_ls_move_inner``, ``loop_ls_move_outer_inner``, ``loop_ls_move_every``, ``loop_move_sweep``
   * - 81
     - Proposed change, the early steer to the rest line at the first rest packet: it kept lines only up to the end line, so an end packet that spans two lines, or a pass that reads on past the end after a move to a later LE, refetched the line after it.
     - medium
     - The early steer waits until the line after the end line is in the fetch buffer and keeps it. A rest that starts in the end line gets no early steer.
     - ``loop_ls_move_early_rest`` (the later-LE variant still loses 1 or 2 cycles, known issue)
   * - 82
     - Proposed change: a one-cycle request for the early steer could be pushed out by the fetch of a moved start under a DMA wait and then fall back to the late steer.
     - medium
     - The request is held per loop until it is taken or cancelled. A move that keeps the start fetches no new start.
     - ``loop_ls_move_first_dma``
   * - 83
     - Proposed change: the count of kept lines could reach 8, which a 3-bit count wraps to 0 and which would empty the fetch buffer in mid-pass.
     - medium
     - The count is taken modulo 8 before one is added, the copy of the end line nearest the head is used, and at most 6 lines are kept.
     - ``loop_ls_move_inner_overflow``, ``loop_ls_move_first_dma``
   * - 84
     - The review of this change also worked about twenty cases without a fault, among them moves in the first, second and eighth packet with and without a DMA wait on both builds, the first pass after a return, nested pairs with either loop owning the rest, the end line at the head, in the middle or still waiting for its data, taken branches, halts, flushes and vector-line reads at the steer, and a count of 2.
     - none
     - No fault found.
     - ``loop_ls_move_first_dma``, ``loop_ls_move_every``, ``loop_move_sweep``
   * - 85
     - Proposed change, F0 keeps its record of a follow when a move to LS of the other loop ends the rest hint: a packet that holds that move together with a taken branch out of the body could set the kept record and clear it in one cycle, and a kept record that survived the branch would suppress the catch-up steer at the next back-edge while the followed lines were gone, 3 to 6 cycles.
     - medium
     - Every clear of the kept record wins over its set, and the record of LOOP1 clears only at its own end decision.
     - ``loop_move_sweep``, ``loop_ls_move_both``, ``loop_ls_move_branch_out``
   * - 86
     - The review of this change also worked about fifteen cases without a fault, among them nested pairs in which both loops move LS early or late with and without a DMA wait, the last inner pass and its exit, the last outer pass, moves of LE0, LE1 and LS1, setups, interrupts, halts and steps, and both loops ending on one packet. It confirmed the two causes that stay open: the lookup's choice of a later copy after a move to a later LE, and the start lines of a followed outer pass that the loop buffer replays, which fill the fetch buffer.
     - none
     - No fault found. The two open causes are known issues.
     - ``loop_move_sweep``, ``loop_ls_move_early_rest``
   * - 87
     - Proposed change, the re-arm through RETE's own return (RETE's commit carries EBD and EBT, and the branch unit and PA take over the owed count when RETE's shadow ends): nothing cleared the owed count once applied, so the count reloaded at every last delay packet, no interrupt or halt was taken after EBT, and a later fault saved the old EBD and EBT.
     - high
     - The branch unit clears its owed count at the hand-over and at every flush, and PA clears its copy at the RETE landing and at a flush.
     - ``irq_rearm_latency``, ``return_rearm_timing``
   * - 88
     - Proposed change, as above: an owed packet with a vector op could be held in EX1 by a full queue while it is no boundary, so entry took up to 134 cycles on the small build and 1030 on the large.
     - high
     - A RETE with EBD set commits only with 4 + EBD free queue entries, and elaboration requires a queue of at least 7 entries.
     - ``irq_rearm_vq_full`` (32 and 56 cycles before, at most 16 after)
   * - 89
     - Proposed change, a DTCM priority for the scalar accesses of that shadow while an interrupt is chosen: the DMA could wait about 13 cycles for a contended bank, against the requirement of a grant within 4 cycles.
     - high
     - The priority was not built. No arbitration keeps both bounds when partial DMA beats and partial scalar stores meet on one bank, so interrupt entry after a re-arming RETE is not bounded by 16 cycles (24 derived, architecture, Interrupt entry). Listed as a known issue.
     - ``irq_rearm_shadow_loads`` (known issue)
   * - 90
     - Proposed change, as above: with DMA writes into the ITCM every fetch after the RETE waits a merge cycle and a DMA grant, so the handler reaches EX1 by cycle 17, and an ITCM priority for these fetches would break the ITCM bound of the DMA.
     - high
     - No ITCM priority was built. The miss is listed as a known issue.
     - ``irq_rearm_itcm_dma`` (known issue on the large and mid-span builds)
   * - 91
     - Proposed change, as above: skip counters of the DTCM priority could start a shadow used up, and the priority flag would lengthen a DTCM path that already misses timing.
     - medium
     - The priority was not built, so neither arises.
     - none needed
   * - 92
     - Proposed change, as above: EBT was used as written, so a value with bits 1:0 set or above the ITCM was loaded as the owed target.
     - low
     - The owed target is aligned by the branch unit, wrapped at the landing in PA and saved modulo ``ITCM_BYTES``, and the model aligns it as well.
     - ``rearm_ebt_written``
   * - 93
     - Proposed change, as above: the front end seemed not to learn of the re-armed landing, and the priority of the EBT fetch was not given.
     - low
     - No fault. EBT goes to F0 as a taken-branch target, which wins F0 in its cycle, and the RETE commit is a return, which ends the rest hint and the steer.
     - ``return_rearm_timing``, ``irq_rearm_itcm_dma``
   * - 94
     - Proposed change, as above: the documents missed the step rule, the wait of owed packets for fetch and the DMA bounds.
     - low
     - The interface gives the step of a re-arming RETE, and the architecture says that owed packets can wait for the ITCM. The DMA bounds are unchanged.
     - none (documents)
   * - 95
     - The review of this change also worked fifteen cases without a fault, among them an NMI at each cycle from 2 before to 3 after the RETE commit, EBD 1 to 3 with near and far EBT, a fault in each delay and owed packet, a second exception, owed packets over four lines, the wrap at the top of the ITCM, halt and step, and an owed packet that ends a loop body.
     - none
     - No fault found.
     - ``return_rearm_timing``, ``irq_rearm_latency``, ``irq_rearm_shadow_loads``
   * - 96
     - Proposed change, F0 drops spent head lines of the pass before a followed pass when it has no room and PA reads the loop buffer: a drop request left over from before a flush could take two entries from an empty buffer in the cycle after it.
     - high
     - No fault as built. A drop needs a registered count of 7 or 8 with a spent head entry, its request loads 0 in a flush or truncation cycle, and all marks are wiped after a flush. Assertions check that the head and count stay in range.
     - ``loop_irq_last``, ``loop_count_irq``, ``irq_return_loop_dma``, ``random_prog``
   * - 97
     - Proposed change, as above: a refill of a dead copy cleared the follow marks of its entry, so the lost cycles came back in a body with a taken branch after a DMA write.
     - medium
     - A refill keeps the marks, and only a new fill clears them.
     - none: no test refills a marked line
   * - 98
     - Proposed change, F0 keeps its follow record across a move to LE: the keep judged the end line, not the end packet, so an end packet crossing into the line after lost 3 to 5 cycles.
     - medium
     - A packet in the last line in front of a followed pass pops no further than that copy, so a crossing end packet keeps the copies after it.
     - ``loop_le_move_rest`` (its ``cross_1`` case on the small build still loses 1 cycle in the first pass, known issue)
   * - 99
     - Proposed change, as above: the keep compare of the end line was not taken modulo the ITCM at its top.
     - medium
     - The compare is taken modulo the line count.
     - none: no test moves LE across the top after an early steer
   * - 100
     - Proposed change, as above: the keep had no clear for a second move to LE in the same pass or for a move to LC.
     - medium
     - Every committed move to LE judges the keep again, and a move to LC clears it.
     - ``loop_le_move_rest`` (second move); the move to LC has no test
   * - 101
     - Proposed change, as above: the priority of setting and clearing the marks in one cycle, the gating of the pend release in a flush cycle, which loop wins in nested loops, and the timing of the new loop-buffer term were not stated.
     - low
     - The marks are set a cycle after their event from registers, wipe first. The release loads 0 in a flush cycle. A follow of the other loop clears the keep, as the architecture has it. Unit synthesis figures are in Timing.
     - ``loop_ls_move_early_rest``, ``make synth``
   * - 102
     - The review of this change also worked twelve cases without a fault, among them the nested case at setup words 0 to 3 with and without DMA writes, drops beside interrupts and taken branches, exits after a drop, moves to LE to four positions around the old end, and bodies across the top of the ITCM.
     - none
     - No fault found.
     - ``loop_move_nested_pass``, ``loop_move_sweep``, ``loop_ls_move_early_rest``
   * - 103
     - Proposed change, the even ITCM row formed for each F0 line source and the fetch request selecting the bank row last: the row select could disagree with the grant, so a fetch read the DMA row or a DMA write landed at the fetch row.
     - high
     - No fault as built. The DMA row is selected only for a DMA request on that bank in its turn and without a merge, and fetch always enables both banks. An assertion ties the row of every access to its grant, and the ITCM proof runs it.
     - ``make formal`` (ITCM tasks), every test with DMA writes into the ITCM
   * - 104
     - Proposed change, as above: the fetch of a moved loop boundary was not among the listed line sources.
     - high
     - No fault. Moved boundaries reach F0 through the steer line, which has its own row.
     - ``loop_ls_move``, ``loop_le_move_exit``, ``loop_ls_le_move``, ``loop_move_sweep``
   * - 105
     - Proposed change, the flush-cycle follow hint judged from the line of the redirect pc: the gating of the F0 wait, the equality of the new entry address with the resume address, the row width at the top line, equivalence at only one size and the test list were not stated.
     - low
     - The wait is masked in a flush cycle. Assertions check the entry address against the resume address and the row against its line. The old RTL was proved equal to the new netlist at three sizes, and the halt, step and entry tests were run.
     - ``br_target_wrap``, ``br_pc_wrap``, ``loop_body_top``, ``irq_entry_timing``
   * - 106
     - The review of this change also worked fourteen cases without a fault, among them every line source at odd and even lines, line 0 and the last line, a DMA write and a fetch on one bank with and without a merge, and flushes with the redirect pc in the end line, the line after it and elsewhere.
     - none
     - No fault found.
     - ``itcm_redirect_resident``, ``irq_entry_contended``
   * - 107
     - Proposed change, loop-buffer recordings kept apart from stand-ins for fetch, with written and stale marks and undo records: a capture in the commit cycle of a guarded move to LS escaped the discard, so a packet that ran after the commit stayed recorded.
     - high
     - A capture in that cycle is written as a stand-in, or not at all where it would replace a covered recording.
     - ``loop_ls_move_inflight_words``, ``loop_ls_move_new_words``
   * - 108
     - Proposed change, as above: a DMA write that arrived while a slot was being written was never marked on that slot.
     - high
     - The DMA line is compared against the capture, the staged entry and the entry kept by an undo record.
     - ``loop_capture_dma_stale``, ``loop_mvc_dma_new``
   * - 109
     - Proposed change, as above: a recording pass that recorded a stand-in cleared its written mark.
     - high
     - The recording keeps the marks of the stand-in.
     - ``loop_unrecorded_inner_words``
   * - 110
     - Proposed change, as above: an undo record could bring back a written stand-in across the flush that drops it.
     - high
     - No fault as built. A record applies the drop rule of the flush. An assertion checks that every stale entry is a recording.
     - ``loop_flush_capture_words``
   * - 111
     - Proposed change, as above: the stale mark seemed to arrive a cycle late for the packet read in the landing cycle.
     - high
     - No fault. PA reports the landing in the cycle before the target is in PA, and the marks are set at that edge.
     - ``loop_ls_move_new_words``
   * - 112
     - Proposed change, as above: a packet that waits for a move to LS or is fetched again inside a branch shadow breaks the bound on interrupt entry.
     - high
     - Narrowed. Only a stale packet behind a guarded move to LS in flight waits. Such a packet in a shadow right behind a guarded move whose guard passes can still be fetched again inside the shadow. Listed as a known issue.
     - none: no test builds that case
   * - 113
     - Proposed change, as above: a stale inner start packet made every inner back-edge fetch.
     - medium
     - A packet read from the fetch buffer in place of its stale slot pops no line, so its lines stay for the next inner pass. The back-edges take no cycle while those lines fit the fetch buffer, which is listed as a limit.
     - ``loop_unrecorded_inner_edges``
   * - 114
     - Proposed change, as above: capturing nothing behind an unguarded move to LS cost the first inner back-edge.
     - medium
     - Not built that way. The packets behind the move are captured and stay as stand-ins.
     - ``loop_ls_move_first_dma``, ``loop_ls_move_outer_inner``
   * - 115
     - Proposed change, as above: the capture positions kept at interrupt entry kept entries that no return matched.
     - medium
     - Every return drops the youngest entry, the youngest match wins, and a third entry drops the oldest.
     - ``loop_return_nested``, ``irq_random_vector``
   * - 116
     - Proposed change, as above: the rest line latched at a guarded move was not cleared when its guard failed, and the line compare at the top of the ITCM was not stated.
     - low
     - The latch was not built. Line compares are taken modulo the line count.
     - ``loop_body_top``
   * - 117
     - The review of this change also worked fourteen cases without a fault, among them moves to LS with DMA writes before and after the commit, a guarded move whose guard fails, nested loops returning from a handler into the inner body, DMA writes into lines that a stand-in or only a recording covers, and halt and step in a body.
     - none
     - No fault found.
     - ``loop_ls_move_new_words``, ``loop_flush_capture_words``, ``halt_step_loop``
