Timing
======

The core runs on one clock, ``clk_i``, at 425 MHz (2,353 ps), on ASAP7 with
the fakeram macros behind ``sy_ram_sp``. Synthesis times the netlist at the
slow corner (SS, RVT cells, 0.63 V, 100 C). Layout times every block at the
slow corner (WC) and at the fast corner (BC: FF, 0.77 V, 25 C). The fakeram
macros have a single library, so the same macro timing is used at both
corners.

Every figure below comes from one sign-off run on the RTL of commit
``689971f``: ``make -j5 synth pnr equiv SYNTH_THREADS=2 PNR_THREADS=2
EQUIV_THREADS=2`` in a fresh clone, followed by ``make gates``. The three
targets of the first call finished without an error in 18 min of wall time on
an 8-core machine that was also running the full simulation suite. Later
commits change no file under ``rtl/``, ``syn/`` or ``tools/``.

Constraints
-----------

One SDC, ``syn/sy_dsp.sdc``, serves synthesis and layout of every block.

- ``clk_i`` has a period of 2,353 ps. No other clock is defined.
- Every data input has a maximum delay of 30% of the period (706 ps) and a
  minimum delay of 0. Every output has a maximum delay of 706 ps and a minimum
  delay of 0, so an output must be stable from the clock edge (hold) and must
  be valid 706 ps before the next edge (setup).
- The port delays count from the arrival of ``clk_i`` at the clock pin of one
  flip-flop of the block (``-reference_pin``). The logic beyond a port runs
  from registers on a tree balanced with the block's own, so its edge comes
  with the tree latency and not at ``clk_i``. Counted from ``clk_i``, a unit
  laid out alone would see its whole tree latency as skew on every port path,
  which hurts hold at the inputs and setup at the outputs. The reference pin
  follows the tree at each corner, which a virtual clock with one source
  latency cannot do. Before the clock tree step, and in synthesis, the
  reference pin sees the ideal clock edge. A block without registers
  (``sy_salu``, ``sy_valu``, ``sy_vperm``, ``sy_vcap``, ``sy_fetch_align``)
  has no tree and counts from ``clk_i``.
- The reference should sit at the median insertion delay of the block's tree,
  but the SDC is read before the tree is built. It therefore takes the
  flip-flop whose clock pin sorts first by full name, and never a RAM macro.
  The tree reaches the macros on a branch of their own, well before the
  flip-flops, while the flip-flops are nearly all of the sinks and lie close
  together, so any of them is near the median (see the large ``sy_dtcm``
  under Layout). The name makes the choice independent of the order in which
  a tool writes its netlist. Up to ``213c6e0`` the reference was the first
  register that the netlist listed, and on ``77ee4bb`` the first by name,
  macros included in both.
- The ``trc_*`` outputs of ``sy_dtcm`` and ``sy_vissue`` are false paths. They
  feed only the commit monitor of the testbench, the core leaves them open,
  and synthesis removes them at the top. Laid out alone, ``sy_dtcm`` otherwise
  times a port-to-port path from the DMA read request to its trace of the bank
  write data that has no function in the chip.
- ``rst_ni`` is a false path, and so are the asynchronous set and clear pins of
  the registers. The reset net has no buffer tree before placement, so only
  data pins are timed until then. The layout drops the exception on the clear
  and preset pins before the clock tree step (``syn/reset_timing.tcl``), and
  from there on the recovery and removal checks of every register are timed
  from the reset synchronizer.
- At the top, ``rst_ni`` stays a false path through layout. It is
  asynchronous and reaches only the reset synchronizer, where the first stage
  of the core's reset samples it and the port reset flop takes it on its
  clear. The core's reset tree starts at the second stage, a clock-launched
  flop, so its recovery and removal checks and the TCM enables that it gates
  as data are timed from the clock. In a unit laid out alone, ``rst_ni`` is
  the synchronized reset and is timed from the clock tree on like any other
  input.
- At the top, ``irq_i`` and ``nmi_i`` are false paths. They may come from any
  clock domain and reach only the first stage of their two-flop synchronizer,
  whose second stage absorbs a metastable sample. In a unit laid out alone the
  same ports carry the synchronized levels and keep the port budget.

There are no multicycle paths and no other false paths.

Synthesis
---------

``make synth`` synthesizes the small build whole, the large build whole and the
large build unit by unit, each unit as top with the large parameters that it
declares. The reports of each run are written to
``build/synth/<build>/<unit>/`` and the summary to ``build/synth/summary.txt``.
The summary also fails a top whose interrupt synchronizer is timed from
``irq_i`` or ``nmi_i``.

Two slacks are given for every run:

- *Slack* times the netlist with ideal clocks and wires estimated from fan-out,
  before any repair of wide nets. It reads low on nets with a large fan-out.
- *Estimate* is the synthesis estimate of the layout, with wires, clock tree
  and port buffers. Synthesis trades all time beyond it for area, so a met run
  shows a few ps here.

All 21 runs completed and every one meets the estimate. By the ideal clock
the two whole builds and five large units miss, on the paths named in the
table. The large build whole grew from 1,170,455 cells on ``1a3f6c5`` to
1,292,015. The cause of that growth was not looked into.

.. list-table:: ``make synth`` on ``689971f``
   :header-rows: 1

   * - Run
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Worst path by the ideal clock, where it misses
   * - small ``sy_dsp``
     - -272.8
     - 59.4
     - 176,160
     - ``u_fetch.fb_head_q[0]`` to ``u_fetch.u_pa.u_loop_buffer.closed_q[12]``
   * - large ``sy_dsp``
     - -828.1
     - 91.9
     - 1,292,015
     - ``u_scalar_rf.win_q[58]`` to ``u_fetch.u_pa.u_queue.queue_q[649]``
   * - large ``sy_fetch``
     - -135.6
     - 16.0
     - 77,010
     - ``fb_head_q[1]`` to ``u_pa.u_loop.u_state.loop_q[87]``
   * - large ``sy_dispatch``
     - -39.2
     - 15.9
     - 15,376
     - ``pkt_i[276]`` to ``ex_pkt_q[1206]``
   * - large ``sy_scalar_rf``
     - 233.2
     - 8.0
     - 16,250
     -
   * - large ``sy_pred_rf``
     - 1532.3
     - 1451.8
     - 49
     -
   * - large ``sy_salu``
     - 41.2
     - 4.7
     - 1,618
     -
   * - large ``sy_branch``
     - 395.2
     - 275.5
     - 1,629
     -
   * - large ``sy_sls``
     - 113.8
     - 15.5
     - 1,595
     -
   * - large ``sy_vcap``
     - 60.6
     - 2.0
     - 1,063
     -
   * - large ``sy_ctrl``
     - 50.2
     - 2.1
     - 2,488
     -
   * - large ``sy_vq``
     - 868.9
     - 313.7
     - 24,020
     -
   * - large ``sy_vissue``
     - -207.0
     - 0.4
     - 565,730
     - ``u_vmac.v1_x1_q[999]`` to ``u_vmac.v2_high1_q[1473]``
   * - large ``sy_valu``
     - 52.7
     - 27.2
     - 40,418
     -
   * - large ``sy_vperm``
     - 41.1
     - 23.5
     - 100,052
     -
   * - large ``sy_vmac``
     - 74.0
     - 37.1
     - 251,209
     -
   * - large ``sy_vlsu``
     - -65.1
     - 14.0
     - 458,589
     - ``u_expand.pos_q[0][5]`` to ``eng_sel_q[29]``
   * - large ``sy_dtcm``
     - -150.7
     - 55.5
     - 25,442
     - ``dma_rd_req_i[10]`` to the row register of bank 12
   * - large ``sy_dma_slave``
     - 175.2
     - 106.8
     - 5,882
     -
   * - large ``sy_vissue_stage``
     - 363.1
     - 120.6
     - 19,830
     -
   * - large ``sy_vissue_rf``
     - 256.8
     - 4.1
     - 134,875
     -

Layout
------

``make pnr`` synthesizes each block and runs the router under the stock
OpenROAD-flow-scripts flow from ``syn/config.mk`` and ``syn/sy_dsp.sdc``, from
floorplan to the final report. The small build is laid out whole. The large
build is laid out unit by unit, and a large unit that has more than 40,000
cells after synthesis is laid out by its submodules, with fewer vector lanes
or with fewer slots. Every reduced parameter stays inside the span between
the small and the large build. ``sy_fetch`` (77,010 cells) is laid out by
``sy_fetch_itcm`` and ``sy_fetch_align`` at full size and by ``sy_fetch_pa``
and the whole fetch at four slots, which hold the fetch buffer and line select.
``sy_vissue`` (565,730 cells) is laid out by its issue stage at full size, its
register file, VALU and permute unit with 256-bit vectors and its MAC with
128-bit vectors. The load-store unit grows with the product of the vector
width and the row of all DTCM banks, so it keeps the 16 banks of the large
build and is laid out with 128-bit vectors over 32-bit banks.

The config sets the slow and fast corners with the macro libraries behind the
cell libraries, a 45% core utilization and a 60% placement density, and a
halo of 2 um around each macro. Three hooks are OpenROAD Tcl in ``syn/``:

- ``floorplan_size.tcl`` widens the core of a unit whose ports need more edge
  than its cells give. Units with wide ports and few cells (``sy_branch``, for
  example) are laid out at a low utilization for that reason.
- ``reset_timing.tcl`` drops the reset exceptions before the clock tree step.
- ``block_report.tcl`` writes the figures of the routed block.

A block passes when every net is routed, the router reports no DRC violation,
and no setup or hold slack is negative at either corner after extraction of
the routed wires. ``syn/pnr_summary.py`` reads the reports of every block and
writes one table to ``build/pnr/summary.txt``. A missing report, a missing
section or a line that it cannot read fails the target, and so does a block
that misses.

Utilization is the area of the cells and macros over the core area. All 22
blocks pass, with every net routed and no DRC violation.

.. list-table:: ``make pnr`` on ``689971f``
   :header-rows: 1

   * - Block
     - Parameters
     - Cells after synthesis
     - Cells routed
     - Macros
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - small ``sy_dsp``
     - small build
     - 176,160
     - 194,851
     - 16
     - 46%
     - 166.9
     - 7.3
     - 1004.4
     - 5.6
   * - large ``sy_dispatch``
     - large
     - 15,376
     - 18,534
     - 0
     - 33%
     - 357.7
     - 18.7
     - 878.0
     - 6.7
   * - large ``sy_scalar_rf``
     - large
     - 16,250
     - 20,807
     - 0
     - 53%
     - 224.1
     - 16.9
     - 587.8
     - 4.5
   * - large ``sy_pred_rf``
     - large
     - 49
     - 92
     - 0
     - 79%
     - 1505.9
     - 20.2
     - 1579.6
     - 8.7
   * - large ``sy_salu``
     - large
     - 1,618
     - 1,798
     - 0
     - 50%
     - 49.8
     - 0.0
     - 506.8
     - 0.0
   * - large ``sy_branch``
     - large
     - 1,629
     - 3,150
     - 0
     - 10%
     - 328.8
     - 11.1
     - 644.6
     - 5.5
   * - large ``sy_sls``
     - large
     - 1,595
     - 2,327
     - 0
     - 41%
     - 167.7
     - 11.5
     - 566.2
     - 6.1
   * - large ``sy_vcap``
     - large
     - 1,063
     - 1,702
     - 0
     - 11%
     - 64.9
     - 0.0
     - 516.6
     - 0.0
   * - large ``sy_ctrl``
     - large
     - 2,488
     - 3,485
     - 0
     - 9%
     - 97.3
     - 15.8
     - 535.6
     - 5.0
   * - large ``sy_vq``
     - large
     - 24,020
     - 26,253
     - 0
     - 48%
     - 1042.9
     - 29.0
     - 1344.1
     - 7.8
   * - large ``sy_dtcm``
     - large
     - 25,442
     - 54,886
     - 64
     - 46%
     - 96.0
     - 13.0
     - 501.8
     - 9.9
   * - large ``sy_dma_slave``
     - large
     - 5,882
     - 7,122
     - 0
     - 51%
     - 814.5
     - 14.2
     - 874.2
     - 3.4
   * - large ``sy_fetch_itcm``
     - large
     - 3,013
     - 5,238
     - 16
     - 46%
     - 747.7
     - 19.8
     - 845.9
     - 7.3
   * - large ``sy_fetch_align``
     - large
     - 987
     - 1,787
     - 0
     - 30%
     - 259.7
     - 72.7
     - 606.6
     - 36.5
   * - large-i4 ``sy_fetch_pa``
     - ``ISSUE_W=4``
     - 41,904
     - 48,268
     - 0
     - 49%
     - 33.5
     - 28.8
     - 487.6
     - 12.0
   * - large-i4 ``sy_fetch``
     - ``ISSUE_W=4``
     - 53,093
     - 59,215
     - 16
     - 46%
     - 252.7
     - 20.4
     - 643.2
     - 9.3
   * - large-v256 ``sy_valu``
     - ``VLEN=256``
     - 9,644
     - 10,967
     - 0
     - 50%
     - 85.2
     - 87.9
     - 527.1
     - 43.4
   * - large-v256 ``sy_vperm``
     - ``VLEN=256``
     - 7,830
     - 9,352
     - 0
     - 51%
     - 214.8
     - 84.1
     - 589.2
     - 42.2
   * - large ``sy_vissue_stage``
     - large
     - 19,830
     - 36,338
     - 0
     - 3%
     - 549.5
     - 2.7
     - 743.0
     - 0.7
   * - large-v256 ``sy_vissue_rf``
     - ``VLEN=256``
     - 33,812
     - 40,876
     - 0
     - 51%
     - 261.2
     - 42.1
     - 593.8
     - 13.1
   * - large-v128 ``sy_vmac``
     - ``VLEN=128``
     - 30,851
     - 33,399
     - 0
     - 48%
     - 400.7
     - 22.6
     - 1041.5
     - 6.2
   * - large-v128-w32 ``sy_vlsu``
     - ``VLEN=128``, ``DTCM_BANK_W=32``
     - 34,593
     - 40,174
     - 0
     - 50%
     - 381.5
     - 24.7
     - 769.4
     - 7.3

The fast-corner hold of ``sy_vissue_stage`` is the smallest margin of the run, on the wire
from ``head_i`` to ``vmac_vb_o``.

Equivalence
-----------

``make equiv`` proves each routed netlist equal to the RTL of its block, with
the parameters of its layout, in two steps that chain:

- The netlist of synthesis is proved against a reference written from the
  RTL. Registers are matched freely rather than one to one, and every
  power-up state of the netlist must act as some power-up state of the RTL.
  The intermediate stages of the synthesis run guide the search.
- The routed netlist is proved against the netlist of synthesis register by
  register, from every power-up state. The step first checks that the layout
  read exactly that netlist.

Only a proof passes: a difference and an undecided proof both fail the target.
Macros are compared at their pins. The first step needs only synthesis, so it
can run beside the layout.

The checker also guards against pulses on clocks and clears that the RTL
lacks. At the top of the core the second stage of the reset synchronizer
clears every other register. With registers matched freely the guard finds no
partner of its own for it and stops the first step without an answer. This
was seen on the small build, and on a two-stage synchronizer in front of an
8-bit accumulator with and without a reset named. For the top the guard is therefore
off in the first step, and ``dv/gates/control_pins.py`` checks instead that
every clock pin of the netlist is driven from ``clk_i`` and every clear and
preset pin from ``rst_ni``, a tie cell or the synchronizer, through buffers
and inverters alone. The second step keeps the guard, so the clock and reset
trees that the layout builds are covered by the proof.

The clock and clear check of the small build found 26,118 clock pins on
``clk_i``, 5,759 clear pins on the reset synchronizer, one on ``rst_ni`` (the
port reset flop of the synchronizer) and 5,760 tied off, and passed. Every
proof of both steps ended equivalent (exit 0).

.. list-table:: ``make equiv`` on ``689971f``, wall time of each step with two threads beside the simulation suite
   :header-rows: 1

   * - Block
     - Synthesis against RTL (s)
     - Layout against synthesis (s)
   * - small ``sy_dsp``
     - 155
     - 12
   * - large ``sy_dispatch``
     - 9
     - 1
   * - large ``sy_scalar_rf``
     - 6
     - 2
   * - large ``sy_pred_rf``
     - 1
     - 0
   * - large ``sy_salu``
     - 2
     - 1
   * - large ``sy_branch``
     - 1
     - 0
   * - large ``sy_sls``
     - 1
     - 1
   * - large ``sy_vcap``
     - 1
     - 1
   * - large ``sy_ctrl``
     - 1
     - 1
   * - large ``sy_vq``
     - 9
     - 2
   * - large ``sy_dtcm``
     - 6
     - 2
   * - large ``sy_dma_slave``
     - 1
     - 1
   * - large ``sy_fetch_itcm``
     - 1
     - 1
   * - large ``sy_fetch_align``
     - 2
     - 0
   * - large-i4 ``sy_fetch_pa``
     - 24
     - 4
   * - large-i4 ``sy_fetch``
     - 36
     - 15
   * - large-v256 ``sy_valu``
     - 4
     - 0
   * - large-v256 ``sy_vperm``
     - 3
     - 1
   * - large ``sy_vissue_stage``
     - 5
     - 2
   * - large-v256 ``sy_vissue_rf``
     - 11
     - 2
   * - large-v128 ``sy_vmac``
     - 17
     - 2
   * - large-v128-w32 ``sy_vlsu``
     - 11
     - 2

Netlist checks
--------------

``make gates`` runs two simulations of the synthesized small build with the
ASAP7 cell models and the simulation models of the RAM macros (``rtl/sim/``).

- The top-level ``fir`` test runs on a twin of the top whose ports are driven
  by the netlist. An RTL copy beside it gives the commit monitor its trace, and
  every output of the netlist is compared with the RTL copy in every cycle
  after reset. The DTCM is read back through the netlist's DMA port and
  compared with the reference model.
- ``dv/gates/tb_reset_x.sv`` starts the netlist from unknown values with every
  input driven, holds reset for 8 cycles and checks for 64 cycles after its
  release that ``halted_o``, ``exc_valid_o``, ``irq_ack_o`` and the valid and
  ready signals of both AXI ports are known.

Both passed on the netlist of ``689971f`` (176,160 cells). The ``fir`` run kept the MAC
slot busy in 16,384 of the 16,652 kernel cycles (98.4%), as the RTL does.

Failing paths
-------------

Every layout meets at both corners and every synthesis run meets its
estimate. The ideal-clock misses of the table under Synthesis are left to the
RTL and are listed as known issues. The clock was not relaxed and no
exception was added for any of them.

- The small build whole misses from the fetch-buffer head into the closed
  marks of the loop buffer in packet assembly.
- The large build whole misses from the write-port registers of the scalar
  register file into the queue to decode in packet assembly.
- ``sy_fetch`` misses from the fetch-buffer head into the loop state of
  packet assembly. The four-slot fetch and packet assembly that are laid out
  miss by -233.3 and -193.1 ps, both from the fetch-buffer head, the fetch
  into the closed marks of the loop buffer and packet assembly into its loop
  state (their estimates +64.0 and +13.2 ps).
  ``sy_dispatch`` misses from its packet input into the EX1 register,
  ``sy_vissue`` between the MAC products of V1 and V2, ``sy_vlsu`` in the row
  selection of the address cycle and ``sy_dtcm`` from a DMA read request into
  a bank row register.

What was not run
----------------

- The large ``sy_vlsu``, ``sy_fetch_pa`` and the whole fetch at eight slots,
  the vector register file, VALU and permute unit at full size and the MAC at
  full size have no layout. They are synthesized at full size.
- The large build whole is synthesized but not laid out.
- No layout was checked by a DRC deck beyond the router's own checks, and no
  LVS was run. The netlist checks ran on the synthesized netlist, not on the
  routed one.
- The reset's clear arcs are not timed, so the hold of the TCM macro inputs
  just after the core's reset edge rests on an argument (known issues).
