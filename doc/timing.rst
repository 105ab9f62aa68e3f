Timing
======

The core runs on one clock, ``clk_i``, at 425 MHz (2,353 ps), on ASAP7 with
the fakeram macros behind ``sy_ram_sp``. Synthesis times the netlist at the
slow corner (SS, RVT cells, 0.63 V, 100 C). Layout times every block at the
slow corner (WC) and at the fast corner (BC: FF, 0.77 V, 25 C). The fakeram
macros have a single library, so the same macro timing is used at both
corners.

The synthesis figures were measured on the RTL of commit ``fa06861`` by
``make synth``, with the flow of the same commit. After ``ce7065b`` the RTL
changed in the front end and dispatch only (the side buffer, the loop buffer,
the retimed delay-packet check, the PC wrap and the dispatch reset). The small
build whole and the blocks with changed RTL were laid out and proved equal on
``fa06861``. Every other block has the same RTL on both commits, and its
layout figures are those of ``ce7065b``. Its last proof is older still, as
the Equivalence section gives. The split of the vector issue unit came later
and was synthesized, laid out and proved on ``0081d73``. The runs after the
MAC select moved into the MAC are in section Issue stage without the MAC
select. Each figure names its make target and commit.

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
The figures below are from one call of ``make synth SYNTH_THREADS=3`` on the
RTL of commit ``fa06861``, with the flow of the same commit. All 19 runs
completed.

Two slacks are given for every run:

- *Slack* times the netlist with ideal clocks and wires estimated from fan-out,
  before any repair of wide nets. It reads low on nets with a large fan-out.
- *Estimate* is the synthesis estimate of the layout, with wires, clock tree
  and port buffers. Synthesis trades all time beyond it for area, so a met run
  shows a few ps here.

Current RTL
~~~~~~~~~~~

``make synth SYNTH_THREADS=3`` ran all 21 runs on ``1a3f6c5`` in 9 min 45 s,
beside simulations. The RTL has not changed since. Every run meets
the estimate of the layout, both whole builds included. By the ideal clock
the two whole builds and five large units miss (``sy_fetch``, ``sy_dispatch``,
``sy_vissue``, ``sy_vlsu`` and ``sy_dtcm``), with the worst paths named
below. The small build now misses from the fetch-buffer head into the loop
state of packet assembly, and the large build inside the loop unit, from the
capture slot to the suspend flag of a pass that records nothing. The older
runs in the rest of this section are kept for the history of each path.

.. list-table:: ``make synth`` on ``1a3f6c5``, whose RTL is that of the current tree
   :header-rows: 1

   * - Run
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Worst path by the ideal clock

   * - small ``sy_dsp``
     - -264.7
     - 47.3
     - 166,785
     - ``u_fetch.fb_head_q[0]`` to ``u_fetch.u_pa.u_loop.u_state.loop_q[51]``

   * - large ``sy_dsp``
     - -387.0
     - 81.7
     - 1,170,455
     - ``u_fetch.u_pa.u_loop.slot_q[0]`` to ``u_fetch.u_pa.u_loop.suspend_n_q``

   * - large ``sy_fetch``
     - -221.3
     - 41.5
     - 65,601
     - ``commit_i[135]`` to ``u_pa.u_loop.u_state.saved_q[0]``

   * - large ``sy_dispatch``
     - -71.7
     - 10.0
     - 15,617
     - ``pkt_i[185]`` to ``ex_pkt_q[1203]``

   * - large ``sy_scalar_rf``
     - 233.2
     - 8.0
     - 16,250
     - ``rd_sel_i[1]`` to ``rd_data_o[13]``

   * - large ``sy_pred_rf``
     - 1532.3
     - 1451.8
     - 49
     - ``wr_i[24]`` to ``preds_q[0]``

   * - large ``sy_salu``
     - 41.2
     - 4.7
     - 1,618
     - ``op_i[57]`` to ``res_o[27]``

   * - large ``sy_branch``
     - 369.0
     - 269.0
     - 1,489
     - ``op_i[17]`` to ``commit_o[69]``

   * - large ``sy_sls``
     - 111.1
     - 14.2
     - 1,593
     - ``op_i[4]`` to ``eaddr_o[31]``

   * - large ``sy_vcap``
     - 60.6
     - 2.0
     - 1,063
     - ``vmac_i[6]`` to ``entry_o[290]``

   * - large ``sy_ctrl``
     - 41.4
     - 26.3
     - 2,740
     - ``cycle_q[0]`` to ``cycle_q[63]``

   * - large ``sy_vq``
     - 868.9
     - 313.7
     - 24,020
     - ``rd_ptr_q[2]`` to ``head_o[363]``

   * - large ``sy_vissue``
     - -207.0
     - 0.4
     - 565,730
     - ``u_vmac.v1_x1_q[999]`` to ``u_vmac.v2_high1_q[1473]``

   * - large ``sy_valu``
     - 52.7
     - 27.2
     - 40,418
     - ``ctrl_i[22]`` to ``result_o[869]``

   * - large ``sy_vperm``
     - 41.1
     - 23.5
     - 100,052
     - ``body_i[5]`` to ``result_o[843]``

   * - large ``sy_vmac``
     - 74.0
     - 37.1
     - 251,209
     - ``v1_y1_q[418]`` to ``v2_low1_q[674]``

   * - large ``sy_vlsu``
     - -65.1
     - 14.0
     - 458,589
     - ``u_expand.pos_q[0][5]`` to ``eng_sel_q[29]``

   * - large ``sy_dtcm``
     - -99.2
     - 31.9
     - 25,435
     - ``dma_rd_req_i[2]`` to ``g_bank[12].u_bank.u_ram.g_macros.g_rows.row_q[0]``

   * - large ``sy_dma_slave``
     - 175.2
     - 106.8
     - 5,882
     - ``itcm_gnt_i`` to ``wr_ax_q[19]``

   * - large ``sy_vissue_stage``
     - 363.1
     - 120.6
     - 19,830
     - ``head_i[408]`` to ``valu_va_o[0]``

   * - large ``sy_vissue_rf``
     - 256.8
     - 4.1
     - 134,875
     - ``vls_vs_i[0]`` to ``vls_vs_data_o[579]``


.. list-table:: Whole builds, ``make synth`` on ``fa06861`` (runs of ``build/synth/small/sy_dsp`` and ``build/synth/large/sy_dsp``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Slack (ps)
     - Estimate (ps)
     - CPU time
     - Peak memory
   * - small
     - 163,416
     - 24,347
     - 16
     - 60,621
     - -429.0
     - 4.6
     - 2 min 4 s
     - 1.1 GB
   * - large
     - 1,193,591
     - 96,176
     - 80
     - 262,892
     - -385.7
     - 76.4
     - 11 min 1 s
     - 4.6 GB

Both whole builds meet by the layout estimate, the small build with 4.6 ps
and the large build with 76.4 ps. The worst estimate path of the small build
runs from the scalar write winner ``u_scalar_rf.win_q[54]`` to the scalar
write data ``u_scalar_rf.data_q[127]``, and that of the large build from
``u_scalar_rf.win_q[203]`` to the fetch line register
``u_fetch.fetch_line_q[1]``. On ``ce7065b`` the two estimates were 32.0 and
54.7 ps.

By the ideal clock both whole builds miss. In the small build the worst path
starts at the fetch buffer head pointer ``u_fetch.fb_head_q[2]`` and ends at
the loop state ``u_fetch.u_pa.u_loop.saved_q[165]`` (-429.0 ps). In the large
build it starts at the dispatch packet register ``u_dispatch.ex_pkt_q[472]``
and ends at ``u_fetch.u_pa.u_loop.saved_q[144]`` (-385.7 ps). The failing
endpoints are read under Failing paths below.

The large whole build peaked at 4.6 GB, above the 3.7 GB of ``ce7065b``. The
19 runs took 23 minutes of CPU in all, 11 of them for the large build
whole, and 77 minutes of wall time with three threads a run, on a machine
whose load average stood between 50 and 95 on its eight cores.

.. list-table:: Large build unit by unit, ``make synth`` on ``fa06861``
   :header-rows: 1

   * - Unit
     - Worst path start
     - Worst path end
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Macros
   * - ``sy_fetch``
     - ``fb_head_q[0]``
     - ``u_pa.u_loop.loop_q[53]``
     - -49.5
     - 46.9
     - 61,654
     - 16
   * - ``sy_dispatch``
     - ``pkt_i[417]``
     - ``ex_pkt_q[1206]``
     - -57.6
     - 1.7
     - 14,766
     - 0
   * - ``sy_scalar_rf``
     - ``rd_sel_i[1]``
     - ``rd_data_o[13]``
     - 233.2
     - 8.0
     - 16,250
     - 0
   * - ``sy_pred_rf``
     - ``wr_i[24]``
     - ``preds_q[0]``
     - 1532.3
     - 1451.8
     - 49
     - 0
   * - ``sy_salu``
     - ``op_i[57]``
     - ``res_o[27]``
     - 41.2
     - 4.7
     - 1,618
     - 0
   * - ``sy_branch``
     - ``op_i[17]``
     - ``commit_o[69]``
     - 369.0
     - 269.0
     - 1,489
     - 0
   * - ``sy_sls``
     - ``op_i[4]``
     - ``eaddr_o[31]``
     - 113.8
     - 9.7
     - 1,598
     - 0
   * - ``sy_vcap``
     - ``vmac_i[6]``
     - ``entry_o[290]``
     - 60.6
     - 2.0
     - 1,063
     - 0
   * - ``sy_ctrl``
     - ``cycle_q[0]``
     - ``cycle_q[63]``
     - 41.4
     - 26.3
     - 2,740
     - 0
   * - ``sy_vq``
     - ``rd_ptr_q[2]``
     - ``head_o[363]``
     - 868.9
     - 313.7
     - 24,020
     - 0
   * - ``sy_vissue``
     - ``u_vmac.v1_x0_q[592]``
     - ``u_vmac.v2_low0_q[873]``
     - -202.9
     - 2.1
     - 567,206
     - 0
   * - ``sy_valu``
     - ``ctrl_i[22]``
     - ``result_o[869]``
     - 52.7
     - 27.2
     - 40,418
     - 0
   * - ``sy_vperm``
     - ``body_i[5]``
     - ``result_o[843]``
     - 41.1
     - 23.5
     - 100,052
     - 0
   * - ``sy_vmac``
     - ``v2_low0_q[1150]``
     - ``v3_partial_q[1549]``
     - 123.6
     - 22.7
     - 249,454
     - 0
   * - ``sy_vlsu``
     - ``op_i[3]``
     - ``eng_addr_q[105][17]``
     - -127.0
     - 18.7
     - 490,949
     - 0
   * - ``sy_dtcm``
     - ``dma_rd_req_i[2]``
     - ``g_bank[7].u_bank.u_ram.g_macros.g_rows.row_q[0]``
     - -282.4
     - 35.1
     - 19,266
     - 64
   * - ``sy_dma_slave``
     - ``itcm_gnt_i``
     - ``wr_ax_q[19]``
     - 175.2
     - 106.8
     - 5,882
     - 0

Every unit meets by the layout estimate. ``sy_fetch``, ``sy_dispatch``,
``sy_vissue``, ``sy_vlsu`` and ``sy_dtcm`` miss by the ideal clock only, and
the other twelve units meet both figures.

The RTL of fifteen units is the same on ``ce7065b`` and ``fa06861``, and
thirteen of them give the same figures. ``sy_vissue`` and ``sy_dtcm`` differ
with the same RTL because the SDC changed in between (``cce1f83`` and
``2eb3640``): their trace outputs are no longer timed, and the port delays
count from a register's clock pin (see Constraints). ``sy_dtcm`` now misses
by the ideal clock on paths from the DMA read request to the row registers of
the bank wrappers, through one gate that drives 77 pins with a 492 ps slew,
and meets the estimate with 35.1 ps.
The front-end changes after ``ce7065b`` took the large ``sy_fetch`` from
-219.4 ps by the ideal clock and -225.9 ps by the estimate to -49.5 and
46.9 ps, and ``sy_dispatch`` from -32.4 and 31.3 ps to -57.6 and 1.7 ps.

The blocks that ``make pnr`` lays out at reduced sizes were synthesized by
their own run targets on ``fa06861``, with the results below.

.. list-table:: Reduced front-end blocks, ``make build/synth/<build>/<unit>/run.ok`` on ``fa06861``
   :header-rows: 1

   * - Run
     - Worst path
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large-i4 ``sy_fetch_pa``
     - ``fb_tag_i[88]`` to ``u_loop.loop_q[52]``
     - -88.9
     - 35.1
     - 31,333
   * - large-i4 ``sy_fetch``
     - ``fb_head_q[2]`` to ``u_pa.u_loop.loop_q[54]``
     - -165.4
     - 52.6
     - 38,412

The vector issue unit was then split into an issue stage and a register file
(``664a799``), and the split was merged into this branch as ``0081d73``. Its
runs below were made on that commit by their own targets
(``make build/synth/<build>/<unit>/run.ok SYNTH_THREADS=3``). The small build
whole was synthesized again by its own target and gave the netlist of
``fa06861`` with only the names of the vector issue registers changed (they
now hold the ``u_rf`` and ``u_stage`` levels), so its layout and proofs of
``fa06861`` stand for the same gates. The large build whole was not
synthesized again on ``0081d73``.

.. list-table:: Vector issue after the split, on ``0081d73``
   :header-rows: 1

   * - Run
     - Worst path
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large ``sy_vissue``
     - ``u_vmac.v1_x0_q[592]`` to ``u_vmac.v2_low0_q[873]``
     - -202.9
     - 2.1
     - 567,206
   * - large ``sy_vissue_stage``
     - ``head_i[262]`` to ``vmac_b_o[0]``
     - 100.8
     - 23.1
     - 21,212
   * - large ``sy_vissue_rf``
     - ``vls_vs_i[0]`` to ``vls_vs_data_o[579]``
     - 256.8
     - 4.1
     - 134,875
   * - large-v256 ``sy_vissue_rf``
     - ``vmac_va_i[2]`` to ``vmac_va_data_o[153]``
     - 164.5
     - 13.2
     - 33,812

The large ``sy_vissue`` gives the same figures as before the split. The issue
stage and the register file meet both figures at every size run.

The choice of the reference pin was checked on ``611ddde`` with two runs by
their own targets (``make build/synth/<build>/<unit>/run.ok
SYNTH_THREADS=3``). Its RTL is that of ``213c6e0``, with the per-bank vector
grant in ``sy_dtcm`` and the stale marks in the front end. Synthesis times
with ideal clocks, so the reference pin does not change these figures, and
``sy_dtcm`` gave the same reports with the reference of ``213c6e0``.

.. list-table:: Runs on ``611ddde``
   :header-rows: 1

   * - Run
     - Worst path (ideal clock)
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large ``sy_dtcm``
     - ``dma_rd_req_i[2]`` to ``g_bank[12].u_bank.u_ram.g_macros.g_rows.row_q[0]``
     - -99.2
     - 31.9
     - 25,435
   * - small ``sy_dsp``
     - ``u_fetch.fb_count_q[2]`` to ``u_fetch.u_pa.u_loop.loop_q[54]``
     - -326.4
     - 8.3
     - 165,560

The estimate of ``sy_dtcm`` runs port to port, from ``dma_wr_req_i[7]`` to
``v_gnt_o``, and that of the small build from ``u_dispatch.ex_pkt_q[235]``
to ``u_scalar_rf.data_q[159]``. Both runs print only the four notes on
``-reference_pin`` that the Tools document describes under Steps, one for
each port delay command. The router read the SDC on the small netlist of
this run without a warning, by hand with the libraries and LEF files of the
layout, and took ``u_branch.count_q[0]`` as the reference, one of 24,629
flip-flops beside 16 macros. The small build was not laid out on
``611ddde``.

The strided address expansion of the load-store unit was then split at the
bank-row boundary across a register (``e50914f``, in ``sy_vlsu_expand``). At
issue each byte gets its bank position and a carry, and the row parts are
added in the address cycle. The runs below were made by their own targets on
``213c6e0`` before the split and on ``e50914f`` after it
(``make build/synth/large/sy_vlsu/run.ok``,
``make build/synth/small/sy_dsp/run.ok``). The RTL of ``c054589`` differs
from ``e50914f`` in a comment only.

.. list-table:: Load-store unit before and after the address split
   :header-rows: 1

   * - Run
     - Worst path
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large ``sy_vlsu`` (``213c6e0``)
     - ``op_i[3]`` to ``eng_addr_q[105][17]``
     - -127.0
     - 18.7
     - 490,949
   * - large ``sy_vlsu`` (``e50914f``)
     - ``u_expand.pos_q[0][5]`` to ``eng_sel_q[29]``
     - -65.1
     - 14.0
     - 458,589

In the large unit the issue cycle now meets by the ideal clock, with 40.0 ps
on its worst endpoint (``op_i[73]`` to ``u_expand.carry_q[75][0]``). The
unit still misses on the strided row selection of the address cycle, from a
bank bit through the oldest-byte search to the selected bytes. That path
missed by 68.8 ps before the split, and its 24 failing endpoints are all
selected-byte registers. The estimate path is the store scatter, whose logic
did not change. Three earlier forms of the split, which were not committed,
missed by 183.8 to 229.0 ps: per-byte element-size selects fanned out from
the op, the slot choice put its decode ahead of the terms, and one register
per term put the row add behind a fan-out of 27 on the selection path.

.. list-table:: Load-store endpoints of the small build whole, slack by the ideal clock (ps)
   :header-rows: 1

   * - Endpoints
     - ``213c6e0``
     - ``e50914f``
   * - selected bytes (``eng_sel_q``)
     - 392.7
     - 74.0
   * - bank requests (``eng_req_q``)
     - 497.8
     - 275.8
   * - bank rows (``eng_row_q``)
     - 751.8
     - 541.0
   * - pending bytes (``eng_pend_q``)
     - 459.9
     - 370.5
   * - expansion registers
     - -13.5
     - -92.6

In the small build the row add lies on the selection path, as the design
review expected, and the selection still meets. Its expansion endpoints now
miss by up to 92.6 ps from the queue read pointer ``u_vq.rd_ptr_q[0]`` to
``u_vlsu.u_expand.small_row_q[7][1]`` (78 endpoints, against one before),
through the queue head, the stride multiples and the element-size select of
the small multiples. The small build whole gives -252.0 ps (estimate
57.2 ps, 165,340 cells) against -326.4 ps (estimate 8.3 ps) before, with its
worst path elsewhere.

The large ITCM takes sixteen ``fakeram_256x128`` and the large DTCM 64 of them
(16 banks of 1,024 rows by 128 bits).

Note that ``sy_salu``, ``sy_valu``, ``sy_vperm`` and ``sy_vcap`` hold no
registers. Alone they are timed from port to port between the two 30%
budgets, which leaves 941 ps, so they read much tighter than they sit in the
core.

Layout
------

``make pnr`` synthesizes each block and runs the router under the stock
OpenROAD-flow-scripts flow from ``syn/config.mk`` and ``syn/sy_dsp.sdc``, from
floorplan to the final report. The small build is laid out whole. The large
build is laid out unit by unit, and a large unit that has more than 40,000
cells after synthesis is laid out by its submodules, with fewer vector lanes
or with fewer slots. Every reduced parameter stays inside the span between
the small and the large build.

.. list-table:: Blocks of ``make pnr`` (cells of ``fa06861`` for the blocks run again, of ``ce7065b`` for the rest)
   :header-rows: 1

   * - Block
     - Parameters
     - Cells after synthesis
     - Why
   * - small ``sy_dsp``
     - small build
     - 163,416
     - whole build
   * - large ``sy_dispatch``, ``sy_scalar_rf``, ``sy_pred_rf``, ``sy_salu``,
       ``sy_branch``, ``sy_sls``, ``sy_vcap``, ``sy_ctrl``, ``sy_vq``,
       ``sy_dtcm``, ``sy_dma_slave``
     - large build
     - 49 to 24,020
     - under 40,000 cells
   * - large ``sy_fetch_itcm``, ``sy_fetch_align``
     - large build
     - 3,037 and 987
     - submodules of ``sy_fetch`` (61,654 cells)
   * - large-i4 ``sy_fetch_pa``
     - large build with ``ISSUE_W=4``
     - 31,333
     - 48,921 cells at ``ISSUE_W=8``
   * - large-i4 ``sy_fetch``
     - large build with ``ISSUE_W=4``
     - 38,412
     - fetch buffer and line select, which lie outside the submodules
   * - large-v256 ``sy_valu``, ``sy_vperm``
     - large build with ``VLEN=256``
     - 9,644 and 7,830
     - submodules of ``sy_vissue`` (567,206 cells)
   * - large ``sy_vissue_stage``
     - large build
     - 21,212
     - issue stage of ``sy_vissue``
   * - large-v256 ``sy_vissue_rf``
     - large build with ``VLEN=256``
     - 33,812
     - vector register file of ``sy_vissue``
   * - large-v128 ``sy_vmac``
     - large build with ``VLEN=128``
     - 30,823
     - submodule of ``sy_vissue``
   * - large-v128-w32 ``sy_vlsu``
     - large build with ``VLEN=128`` and ``DTCM_BANK_W=32``
     - 34,849
     - 490,949 cells large, 65,777 with ``VLEN=256`` over 32-bit banks

The load-store unit grows with the product of the vector width and the row of
all DTCM banks, so it keeps the 16 banks of the large build and is laid out
with 128-bit vectors over 32-bit banks.

From ``664a799`` on, ``sy_vissue`` holds the issue stage ``sy_vissue_stage``
and the vector register file ``sy_vissue_rf`` beside the VALU, permute and
MAC units. The issue stage is laid out at full size. The register file is
laid out with 256-bit vectors, and its run at full size is given under
Synthesis.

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

The table gives the figures of the routed blocks after extraction.
Utilization is the area of the cells and macros over the core area.

The four blocks whose RTL changed after ``ce7065b`` were laid out on
``fa06861`` with the flow of the same commit, one at a time, each by its own
target (``make build/pnr/<build>/<unit>/flow.ok PNR_THREADS=4``). The table
was then written by ``make pnr`` with ``PNR_BLOCKS`` set to those four
blocks, which found every layout up to date.

.. list-table:: Routed blocks on ``fa06861``, ``make pnr``
   :header-rows: 1

   * - Block
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted
     - Result
   * - small ``sy_dsp``
     - 181,477
     - 16
     - 62,727
     - 46%
     - 153.7
     - 10.4
     - 1050.3
     - 13.3
     - 0
     - 0
     - pass
   * - large ``sy_dispatch``
     - 17,717
     - 0
     - 2,145
     - 37%
     - 303.5
     - 31.5
     - 828.5
     - 8.6
     - 0
     - 0
     - pass
   * - large-i4 ``sy_fetch_pa``
     - 35,831
     - 0
     - 5,010
     - 50%
     - 49.3
     - 30.8
     - 497.5
     - 10.2
     - 0
     - 0
     - pass
   * - large-i4 ``sy_fetch``
     - 43,727
     - 16
     - 28,661
     - 46%
     - 269.5
     - 33.4
     - 606.9
     - 12.4
     - 0
     - 0
     - pass

All four pass. ``sy_fetch_pa`` with four slots, which missed setup by
209.9 ps at the slow corner on ``ce7065b`` (from ``fb_head_i[2]`` to
``dly_ok_o``), now passes with the retimed delay-packet check. The small build
whole has 153.7 ps of setup slack at the slow corner, against 186.1 ps on
``ce7065b``, and the whole fetch at four slots 269.5 ps, against 136.0 ps.

The two blocks of the split vector issue unit were laid out on ``0081d73``
in the same way, and their table was written by ``make pnr`` with
``PNR_BLOCKS`` set to the two blocks. That call fails because of the issue
stage.

.. list-table:: Vector issue blocks on ``0081d73``, ``make pnr``
   :header-rows: 1

   * - Block
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted
     - Result
   * - large ``sy_vissue_stage``
     - 39,000
     - 0
     - 4,260
     - 2%
     - 172.0
     - -12.8
     - 553.3
     - -1.3
     - 0
     - 0
     - FAIL
   * - large-v256 ``sy_vissue_rf``
     - 40,876
     - 0
     - 5,533
     - 51%
     - 261.2
     - 42.1
     - 593.8
     - 13.1
     - 0
     - 0
     - pass

The register file passes. The issue stage misses hold at both corners, on
four endpoints at the slow corner. Its worst path runs from the input
``head_i[173]`` to the output ``vls_op_o[43]`` with no cell between them,
because the stage passes the load-store ops of the queue head straight
through (``vls_op_o`` is ``head_i.vls``). Both port delays count from the
clock pin of ``v1_alu_a_q[0]``, which the launch reaches in 339.0 ps on the
early tree delays and the capture in 374.0 ps on the late ones, with no
pessimism removed, and 22.2 ps of wire does not cover the difference. The
13,670 ports of the stage also set its core, at 2% utilization. Hold repair
after the clock tree and after global routing inserted 1,792 and 367 hold
buffers, and the flow repairs nothing after detailed routing. The path has no function
inside the unit, so we take the fix to be in the RTL: the load-store ops
should go from the queue head to ``sy_vlsu`` in ``sy_vissue`` itself, so
that the stage has no port-to-port wire.

From ``2562875`` on, the load-store ops and their sequence number leave
``sy_vissue`` from its top, and the stage no longer has these ports. On that
commit ``make build/pnr/large/sy_vissue_stage/flow.ok`` routes every net with
no DRC, and hold is met at both corners (+3.0 ps slow, +2.3 ps fast), but
setup now misses by 149.7 ps at the slow corner (+314.7 ps fast), on 38,098
cells. The worst path runs from ``head_i[263]`` through the MAC operand select
to ``vmac_b_o[130]``, port to port, which met with +172.0 ps on ``0081d73``.
The fewer ports give a smaller core, and the reference pin
``v1_alu_a_q[0]`` now sees the clock at 396.7 ps, so the path keeps 922 ps
between the two port budgets and spends most of it on wire and rebuffering.
In the core this select lies between the queue head register and the MAC's
V1 registers and is timed whole by the synthesis of the whole builds. The
select was moved into the MAC on ``ad277ef``, and the stage passes since
(section Issue stage without the MAC select).

The fetch-buffer stale marks were merged after that, as ``7a127e6``, and
change the front end again. On that commit the three fetch runs were
synthesized by their own targets, and only ``sy_fetch_pa`` with four slots
was laid out, by ``make build/pnr/large-i4/sy_fetch_pa/flow.ok``.

.. list-table:: Front-end runs on ``7a127e6``
   :header-rows: 1

   * - Run
     - Worst path (estimate)
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large ``sy_fetch``
     - ``u_pa.u_loop.slot_q[3]`` to ``dly_ok_o``
     - -91.7
     - 43.2
     - 63,451
   * - large-i4 ``sy_fetch``
     - ``u_pa.u_loop.slot_q[3]`` to ``dly_ok_o``
     - -199.9
     - 70.1
     - 39,287
   * - large-i4 ``sy_fetch_pa``
     - ``fb_head_i[2]`` to ``setup_o[1]``
     - -304.4
     - -169.4
     - 31,091

The layout of ``sy_fetch_pa`` with four slots on ``7a127e6`` fails. It misses
setup by 145.4 ps at the slow corner on three endpoints, the worst being the
output ``setup_o[0]``, and has 38.0 ps of hold slack at the slow corner,
397.5 ps of setup and 11.4 ps of hold at the fast corner, no DRC violation
and no unrouted net (35,977 cells). The loop setup output ``setup_o`` is now
decoded from the fetch-buffer head and tags through the stale marks within
the cycle, about 58 gates from port to port, which alone has the 941 ps
between the two port budgets. The whole fetch at four slots meets the
estimate on the same RTL, so the miss belongs to the unit alone, as the
``dly_ok_o`` miss of ``ce7065b`` did. It still fails the block, and the fix
is to be made in the RTL of packet assembly.
Both steps of ``make build/equiv/large-i4/sy_fetch_pa/equiv.ok`` passed on
that layout (exit 0, 29 s and 4 s).

The ITCM write rule then replaced the stale marks and the DMA release of the
loop buffer, and packet assembly was split into its submodules. The loop
setup output ``setup_o`` and the port path behind it are gone. Both fetch
runs with four slots were synthesized by their own targets
(``make build/synth/large-i4/sy_fetch_pa/run.ok`` on ``866dfa6``, whose
packet assembly is unchanged since, and
``make build/synth/large-i4/sy_fetch/run.ok`` on ``7f1c49f``) and laid out by
``make build/pnr/large-i4/sy_fetch_pa/flow.ok`` and
``make build/pnr/large-i4/sy_fetch/flow.ok`` on the same commits.

.. list-table:: Front-end runs under the ITCM write rule
   :header-rows: 1

   * - Run
     - Worst path (ideal clocks)
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large-i4 ``sy_fetch`` (``7f1c49f``)
     - ``u_pa.pc_q`` to ``u_pa.u_loop.u_state.loop_q``
     - -67.6
     - 51
     - 41,679
   * - large-i4 ``sy_fetch_pa`` (``866dfa6``)
     - ``fb_tag_i`` to ``u_loop.u_state.loop_q``
     - -127.9
     - 36
     - 33,317

The estimate names ``dly_ok_o`` as the latest path in both runs. Both
layouts pass, with no DRC violation and no unrouted net:

.. list-table:: Front-end layouts under the ITCM write rule
   :header-rows: 1

   * - Block
     - Cells
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - large-i4 ``sy_fetch``
     - 47,053
     - 46%
     - +207.0
     - +20.4
     - +633.0
     - +13.6
   * - large-i4 ``sy_fetch_pa``
     - 38,659
     - 50%
     - +86.1
     - +25.8
     - +516.0
     - +8.0

Their routed netlists were not proved equal to the RTL, and the whole builds
were not synthesized or laid out again.

The other blocks were laid out on the RTL of ``ce7065b`` with the flow
(``syn/`` and ``tools/``) of ``ec199a4``, by the per-block targets, and
summarized by the same script. ``sy_dtcm`` ran before the last change of that
flow, which only has the flow's own make run with one job. Their RTL, the SDC
and the layout flow are the same on ``fa06861``, so they were not laid out
again.

.. list-table:: Routed blocks on ``ce7065b``, by their own targets
   :header-rows: 1

   * - Block
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted
     - Result
   * - large ``sy_scalar_rf``
     - 20,807
     - 0
     - 2,766
     - 53%
     - 224.1
     - 16.9
     - 587.8
     - 4.5
     - 0
     - 0
     - pass
   * - large ``sy_pred_rf``
     - 92
     - 0
     - 9
     - 79%
     - 1505.9
     - 20.2
     - 1579.6
     - 8.7
     - 0
     - 0
     - pass
   * - large ``sy_salu``
     - 1,798
     - 0
     - 201
     - 50%
     - 49.8
     - 0.0
     - 506.8
     - 0.0
     - 0
     - 0
     - pass
   * - large ``sy_branch``
     - 3,008
     - 0
     - 309
     - 10%
     - 379.2
     - 15.2
     - 665.4
     - 6.6
     - 0
     - 0
     - pass
   * - large ``sy_sls``
     - 2,333
     - 0
     - 306
     - 38%
     - 165.2
     - 11.1
     - 567.2
     - 5.0
     - 0
     - 0
     - pass
   * - large ``sy_vcap``
     - 1,702
     - 0
     - 153
     - 11%
     - 64.9
     - 0.0
     - 516.6
     - 0.0
     - 0
     - 0
     - pass
   * - large ``sy_ctrl``
     - 3,826
     - 0
     - 534
     - 10%
     - 128.6
     - 10.8
     - 545.7
     - 4.7
     - 0
     - 0
     - pass
   * - large ``sy_vq``
     - 26,253
     - 0
     - 3,790
     - 48%
     - 1042.9
     - 29.0
     - 1344.1
     - 7.8
     - 0
     - 0
     - pass
   * - large ``sy_dtcm``
     - 48,233
     - 64
     - 95,280
     - 46%
     - 56.7
     - 18.1
     - 483.6
     - 10.2
     - 0
     - 0
     - pass
   * - large ``sy_dma_slave``
     - 7,122
     - 0
     - 934
     - 51%
     - 814.5
     - 14.2
     - 874.2
     - 3.4
     - 0
     - 0
     - pass
   * - large ``sy_fetch_itcm``
     - 5,105
     - 16
     - 23,067
     - 46%
     - 764.7
     - 14.3
     - 853.2
     - 5.1
     - 0
     - 0
     - pass
   * - large ``sy_fetch_align``
     - 1,787
     - 0
     - 180
     - 30%
     - 259.7
     - 72.7
     - 606.6
     - 36.5
     - 0
     - 0
     - pass
   * - large-v256 ``sy_valu``
     - 10,967
     - 0
     - 1,151
     - 50%
     - 85.2
     - 87.9
     - 527.1
     - 43.4
     - 0
     - 0
     - pass
   * - large-v256 ``sy_vperm``
     - 9,352
     - 0
     - 1,088
     - 51%
     - 214.8
     - 84.1
     - 589.2
     - 42.2
     - 0
     - 0
     - pass
   * - large-v128 ``sy_vmac``
     - 33,751
     - 0
     - 4,550
     - 48%
     - 433.1
     - 32.1
     - 1062.6
     - 12.0
     - 0
     - 0
     - pass
   * - large-v128-w32 ``sy_vlsu``
     - 40,049
     - 0
     - 4,616
     - 50%
     - 217.4
     - 27.1
     - 797.5
     - 8.1
     - 0
     - 0
     - pass

``sy_dtcm`` passes with the port delays counted from a register's clock pin.
On ``d20d0db`` its ports were timed from ``clk_i``, so the tree latency
behind every port path counted as skew, and the unit missed by -191.5 ps of
setup and -715.6 ps of hold at the slow corner after hold repair had stopped
at its buffer limit. On ``ce7065b`` hold repair after the clock tree step
found 63 endpoints and inserted 265 buffers. The tree of that run spans 330
to 692 ps of latency at the slow corner, as the clock tree report gives it.

The rule that picks the reference pin was checked on the large ``sy_dtcm`` by
``make build/pnr/large/sy_dtcm/flow.ok PNR_THREADS=4`` on ``611ddde``, the
first layout of the per-bank vector grant. The reference is
``d_done_q[0]``, the same flip-flop that the netlist listed first, so the
constraints that the flow writes out are the same as under the rule of
``213c6e0``. The same target on ``77ee4bb``, where the rule still admitted the
macros, gave the same figures.

.. list-table:: Large ``sy_dtcm`` on ``611ddde``, ``make build/pnr/large/sy_dtcm/flow.ok``
   :header-rows: 1

   * - Cells
     - Macros
     - Area (um2)
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted
     - Result
   * - 56,986
     - 64
     - 96,482
     - 46%
     - 67.7
     - 20.5
     - 465.3
     - 10.0
     - 0
     - 0
     - pass

The worst setup path at the slow corner runs port to port, from
``dma_rd_req_i[1]`` to ``dma_rd_gnt_o``, and both of its port delays count
from the reference, so it sees no skew. The worst hold endpoint at both
corners is ``d_done_q[0]`` itself, from the DMA write request.

We read the clock arrival at every register clock pin of the routed block
with its extracted parasitics, by hand in the router, from the results of
that target. The tree reaches the 64 macros far earlier than the
flip-flops, and the reference lies within 8 ps of the median of all 4,830
sinks.

.. list-table:: Clock latency of the routed ``sy_dtcm`` (late arrival, ps)
   :header-rows: 1

   * - Corner
     - Macros
     - Flip-flops
     - Median of all sinks
     - Reference ``d_done_q[0]``
   * - WC
     - 391.6 to 487.5
     - 692.2 to 745.0
     - 720.1
     - 727.1
   * - BC
     - 246.5 to 282.8
     - 404.9 to 428.7
     - 413.0
     - 406.5

Timed by hand on the same routed block with the clock pin of the first macro
by name (``g_bank[0]``, row 0, column 0) as the reference, the block would
miss setup by 62.5 ps at the slow corner (on ``s_rdata_o[30]``) and hold by
278.9 ps at the slow corner and 140.4 ps at the fast one. The layout would
have repaired against that reference, so these figures only show how far a
macro lies from the median, not how a layout with it would end.

The rule was also resolved by hand in the router on the netlists of the other
sixteen blocks of ``make pnr`` that hold registers, small ``sy_dsp``
included, each synthesized on ``611ddde`` by its own target. In every one it
picks the same flip-flop as the rule of ``213c6e0``, so their constraints do
not change, and they were not laid out again.

Note that ``sy_salu`` holds no registers and is timed from port to port
between the two 30% budgets, which leaves 941 ps. It passes with 49.8 ps of
setup slack at the slow corner.

The runs of ``fa06861`` took four threads a block on a machine whose load
average stood between 50 and 95 on its eight cores. The runs of ``ce7065b``
took one or two threads at a load between 40 and 65, and the run of
``611ddde`` four threads at a load between 35 and 75. The wall times are far
above what a quiet machine gives, and the CPU times are the better guide.

.. list-table:: Run time of each layout, from the flow's logs
   :header-rows: 1

   * - Block
     - Wall (min)
     - CPU (min)
   * - small ``sy_dsp`` (``fa06861``)
     - 70.0
     - 25.5
   * - large ``sy_dispatch`` (``fa06861``)
     - 4.0
     - 2.0
   * - large ``sy_scalar_rf``
     - 4.2
     - 4.1
   * - large ``sy_pred_rf``
     - 0.3
     - 0.3
   * - large ``sy_salu``
     - 1.5
     - 0.5
   * - large ``sy_branch``
     - 0.7
     - 0.7
   * - large ``sy_sls``
     - 0.5
     - 0.4
   * - large ``sy_vcap``
     - 0.3
     - 0.3
   * - large ``sy_ctrl``
     - 0.8
     - 0.8
   * - large ``sy_vq``
     - 2.0
     - 2.0
   * - large ``sy_dtcm`` (``611ddde``)
     - 14.9
     - 17.9
   * - large ``sy_dma_slave``
     - 0.8
     - 0.7
   * - large ``sy_fetch_itcm``
     - 2.0
     - 1.9
   * - large ``sy_fetch_align``
     - 0.5
     - 0.4
   * - large-i4 ``sy_fetch_pa`` (``fa06861``)
     - 6.0
     - 4.5
   * - large-i4 ``sy_fetch`` (``fa06861``)
     - 7.9
     - 7.0
   * - large-v256 ``sy_valu``
     - 1.1
     - 1.1
   * - large-v256 ``sy_vperm``
     - 1.8
     - 1.7
   * - large ``sy_vissue_stage`` (``0081d73``)
     - 8.7
     - 5.7
   * - large-v256 ``sy_vissue_rf`` (``0081d73``)
     - 5.5
     - 5.7
   * - large-v128 ``sy_vmac``
     - 3.0
     - 2.9
   * - large-v128-w32 ``sy_vlsu``
     - 4.8
     - 4.6

The load-store unit was laid out again after the address split, on
``c054589``, by ``make build/pnr/large-v128-w32/sy_vlsu/flow.ok``. It passes
with 40,174 cells on 4,575 um2 at 50% utilization, no DRC violation and no
unrouted net. Setup and hold slack are 381.5 and 24.7 ps at the slow corner
and 769.4 and 7.3 ps at the fast corner, against 217.4, 27.1, 797.5 and
8.1 ps before the split. Its synthesis on the same commit
(``make build/synth/large-v128-w32/sy_vlsu/run.ok``, 34,593 cells) misses by
98.6 ps by the ideal clock from ``op_i[85]`` to
``u_expand.small_row_q[11][4]``, the same kind of path as in the small build,
and meets the estimate by 3.1 ps. The unit at full width (458,589 cells) was
not laid out.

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

The small build whole was proved on the RTL of ``fa06861`` with the flow of
the same commit. The first step ran as
``make build/equiv/small/sy_dsp/synth/pass EQUIV_THREADS=3`` beside the
layout, and the second as ``make build/equiv/small/sy_dsp/route/pass
EQUIV_THREADS=2`` on the layout of ``make build/pnr/small/sy_dsp/flow.ok``.
The routed cells are counted as the layout counts them.

.. list-table:: Small build whole, ``make build/equiv/small/sy_dsp/equiv.ok`` on ``fa06861``
   :header-rows: 1

   * - Step
     - Cells
     - Compare points
     - Result
     - Threads
     - Wall time (s)
     - CPU time (s)
   * - synthesis against RTL
     - 163,416
     - 1,890
     - equivalent (exit 0)
     - 3
     - 2,511
     - 625
   * - layout against synthesis
     - 181,477
     - 61,056
     - equivalent (exit 0)
     - 2
     - 82
     - 31

The first step took 2,511 s of its 3,600 s budget, against 679 s on
``ce7065b``, while the load average of the machine stood between 70 and 95 on
its eight cores. Its CPU time grew from 527 to 625 s. The budget will need
raising (``EQUIV_WALL``) if the machine stays that loaded.

The clock and clear check of the same call found 24,363 clock pins on
``clk_i``, 5,234 clear and preset pins on the synchronizer, 2 on ``rst_ni``
and 5,236 tied off, and no other driver. On ``ce7065b`` it was also run by
hand on the routed netlist, where it found the same counts through the clock
tree, and on a copy of the synthesized netlist in which one clear pin was
moved to the output of a logic gate, which failed the check. Neither was
repeated on ``fa06861``.

Before the split, the first step alone with the guard on ran for 64 minutes
with one thread and ended without an answer (exit 2), after the checker had
refused the stages at the synchronizer and found no relation between the
registers without them. The single proof from the RTL to the routed netlist
of ``d20d0db`` had not answered after 36 minutes with four threads.

The large blocks below were proved on the RTL of ``d20d0db`` with the flow of
``031e541``, in one step from the RTL to the routed netlist, before the split.
Their times are wall times on the loaded machine, with two threads a proof.

.. list-table:: Large blocks in one step, ``make equiv`` on ``d20d0db``
   :header-rows: 1

   * - Block
     - Result
     - Time (s)
   * - large ``sy_dispatch``
     - equivalent (exit 0)
     - 83
   * - large ``sy_scalar_rf``
     - equivalent (exit 0)
     - 54
   * - large ``sy_pred_rf``
     - equivalent (exit 0)
     - 9
   * - large ``sy_salu``
     - equivalent (exit 0)
     - 48
   * - large ``sy_branch``
     - equivalent (exit 0)
     - 18
   * - large ``sy_sls``
     - equivalent (exit 0)
     - 18
   * - large ``sy_vcap``
     - equivalent (exit 0)
     - 17
   * - large ``sy_ctrl``
     - equivalent (exit 0)
     - 36
   * - large ``sy_vq``
     - equivalent (exit 0)
     - 76
   * - large ``sy_dtcm``
     - equivalent (exit 0)
     - 47
   * - large ``sy_dma_slave``
     - equivalent (exit 0)
     - 37
   * - large ``sy_fetch_itcm``
     - equivalent (exit 0)
     - 16
   * - large ``sy_fetch_align``
     - equivalent (exit 0)
     - 14
   * - large-i4 ``sy_fetch_pa``
     - equivalent (exit 0)
     - 213
   * - large-v256 ``sy_valu``
     - equivalent (exit 0)
     - 195
   * - large-v256 ``sy_vperm``
     - equivalent (exit 0)
     - 42
   * - large-v128 ``sy_vmac``
     - equivalent (exit 0)
     - 113

Every large block was proved equal to its RTL of ``d20d0db``. The two steps
have since been run on three of them, each by its own target
(``make build/equiv/large/<unit>/equiv.ok``): ``sy_pred_rf`` and ``sy_salu``
on the RTL of ``ce7065b`` and ``sy_branch`` on that of ``488bf7a``. Each step
passed in 10 s or less. The other large blocks of the table above have not
been proved on ``ce7065b`` or with the two steps.

The three large blocks whose RTL changed after ``ce7065b`` were proved in the
two steps on ``fa06861``, with two threads a step, each step by its own
target. The table was then confirmed by ``make equiv`` with ``PNR_BLOCKS``
set to the four blocks of ``fa06861``, which found every proof up to date.

.. list-table:: Changed large blocks in two steps, ``make equiv`` on ``fa06861``
   :header-rows: 1

   * - Block
     - Step
     - Compare points
     - Result
     - Wall time (s)
     - CPU time (s)
   * - large ``sy_dispatch``
     - synthesis against RTL
     - 1,522
     - equivalent (exit 0)
     - 72
     - 22
   * - large ``sy_dispatch``
     - layout against synthesis
     - 6,834
     - equivalent (exit 0)
     - 14
     - 5
   * - large-i4 ``sy_fetch_pa``
     - synthesis against RTL
     - 518
     - equivalent (exit 0)
     - 166
     - 56
   * - large-i4 ``sy_fetch_pa``
     - layout against synthesis
     - 16,892
     - equivalent (exit 0)
     - 25
     - 13
   * - large-i4 ``sy_fetch``
     - synthesis against RTL
     - 3,193
     - equivalent (exit 0)
     - 206
     - 96
   * - large-i4 ``sy_fetch``
     - layout against synthesis
     - 22,999
     - equivalent (exit 0)
     - 20
     - 23

Both blocks of the split vector issue unit were proved in the two steps on
``0081d73`` by the same targets and by ``make equiv`` with ``PNR_BLOCKS`` set
to them. The issue stage is proved although its layout misses hold.

.. list-table:: Vector issue blocks in two steps, ``make equiv`` on ``0081d73``
   :header-rows: 1

   * - Block
     - Step
     - Compare points
     - Result
     - Wall time (s)
     - CPU time (s)
   * - large ``sy_vissue_stage``
     - synthesis against RTL
     - 7,340
     - equivalent (exit 0)
     - 62
     - 21
   * - large ``sy_vissue_stage``
     - layout against synthesis
     - 16,570
     - equivalent (exit 0)
     - 8
     - 5
   * - large-v256 ``sy_vissue_rf``
     - synthesis against RTL
     - 1,696
     - equivalent (exit 0)
     - 106
     - 39
   * - large-v256 ``sy_vissue_rf``
     - layout against synthesis
     - 10,464
     - equivalent (exit 0)
     - 4
     - 6

Issue stage without the MAC select
----------------------------------

From ``ad277ef`` on, the MAC multiplier of VMACS and VMACB (``rs[15:0]``, or
lane ``rs`` of ``vb``, in every lane) is selected in the VR operand logic of
``sy_vmac`` and no longer in ``sy_vissue_stage``. The stage loses the ports
``vmac_b_o`` and ``vmac_vb_data_i``, and the MAC takes ``rs[15:0]`` from the
queue head on ``scalar_i`` and the register read of ``vb`` on ``b_i``. No
register moved. The runs below were made on ``1e6d20c``, whose RTL is that of
``ad277ef``, each by its own target, one at a time on a machine with a load
average between 30 and 47.

We proved the old and new RTL of ``sy_vissue`` equal in two ways, by hand
and outside any target:

- Yosys' equivalence passes (``equiv_make``, ``equiv_struct``,
  ``equiv_simple``, ``equiv_induct``) pair every register and output of the
  RTL of ``213c6e0`` and ``ad277ef`` by name, with the unchanged VALU,
  permute unit, register file and VALU decode read as black boxes on both
  sides. Every pair was proved equal with 128-bit, 256-bit and 512-bit
  vectors (13,468, 25,716 and 50,212 pairs, the last in 44 minutes). The same check on a copy whose VMACB select
  swaps neighbouring lanes fails on the 128 bits of the MAC's multiplier
  operand ``u_vmac.y0`` (run with 128-bit vectors). The run with 1,024-bit
  vectors was stopped after 16 minutes, with 3,836 of the 90,917 pairs that
  needed the solver done.
- At full size the equivalence checker proved the netlist of the large
  ``sy_vissue`` run below against a reference written from the RTL of
  ``213c6e0``, with the mode and synthesis hints of the first step of ``make
  equiv`` (exit 0, 9,986 compare points, 2,285 s). The hints came from the
  same run repeated with ``SYNTH_STAGED=large/sy_vissue``, which wrote the
  same netlist. The checker refuses RTL as its candidate, so it could not
  compare the two RTL versions directly.

.. list-table:: Synthesis on ``1e6d20c``, ``make build/synth/<build>/<unit>/run.ok``
   :header-rows: 1

   * - Run
     - Worst path
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - large ``sy_vissue_stage``
     - ``head_i[408]`` to ``valu_va_o[0]``
     - 363.1
     - 120.6
     - 19,830
   * - large ``sy_vmac``
     - ``v1_y1_q[418]`` to ``v2_low1_q[674]``
     - 74.0
     - 37.1
     - 251,209
   * - large-v128 ``sy_vmac``
     - ``v1_y0_q[82]`` to ``v2_low0_q[149]``
     - 111.5
     - 0.7
     - 30,851
   * - large ``sy_vissue``
     - ``u_vmac.v1_x1_q[999]`` to ``u_vmac.v2_high1_q[1473]``
     - -207.0
     - 0.4
     - 565,730

In the large ``sy_vmac`` the select lies on the paths from its inputs to the
V1 registers. Timed from each port on the netlist of that run, the worst path
from ``scalar_i`` runs to ``v1_y0_q[12]`` with 824.1 ps and the worst from
``b_i`` to ``v1_y0_q[45]`` with 1,116.1 ps, by the ideal clock. In the large
``sy_vissue`` the path from the queue head through the read of ``vb`` and the
select, ``head_i[301]`` to ``u_vmac.v1_y0_q[41]``, has 442.2 ps. The tightest
path from the head is the read of ``va`` into ``u_vmac.v1_x0_q[1085]``
(31.0 ps, 39.5 ps by the estimate), as before the change. The large
``sy_vissue`` gave -202.9 and 2.1 ps on ``0081d73``, with the same V1 to V2
paths of the MAC at the top.

.. list-table:: Layout on ``1e6d20c``, ``make build/pnr/<build>/<unit>/flow.ok``
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Utilization
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted
     - Result
   * - large ``sy_vissue_stage``
     - 36,338
     - 4,005
     - 3%
     - 549.5
     - 2.7
     - 743.0
     - 0.7
     - 0
     - 0
     - pass
   * - large-v128 ``sy_vmac``
     - 33,399
     - 4,539
     - 48%
     - 400.7
     - 22.6
     - 1041.5
     - 6.2
     - 0
     - 0
     - pass

The issue stage now meets setup and hold at both corners. Its worst setup
path runs from ``head_i`` to the VALU read address ``valu_va_o[1]``. Hold is
tightest on ``vmac_vb_o[3]``, a wire from ``head_i`` to the output with no
cell between them, as the ``vls_op_o`` wire that missed hold on ``0081d73``,
and it passes with 0.7 ps at the fast corner. The MAC with 128-bit vectors
holds the select with 8 lanes and gives figures close to those of
``ce7065b`` (433.1, 32.1, 1062.6 and 12.0 ps).

.. list-table:: Equivalence on ``1e6d20c``, ``make build/equiv/<build>/<unit>/equiv.ok``
   :header-rows: 1

   * - Block
     - Step
     - Compare points
     - Result
     - Wall time (s)
   * - large ``sy_vissue_stage``
     - synthesis against RTL
     - 6,106
     - equivalent (exit 0)
     - 31
   * - large ``sy_vissue_stage``
     - layout against synthesis
     - 15,336
     - equivalent (exit 0)
     - 8
   * - large-v128 ``sy_vmac``
     - synthesis against RTL
     - 570
     - equivalent (exit 0)
     - 68
   * - large-v128 ``sy_vmac``
     - layout against synthesis
     - 10,864
     - equivalent (exit 0)
     - 11

The small build whole was synthesized on ``1e6d20c`` by ``make
build/synth/small/sy_dsp/run.ok``, and the RTL of ``213c6e0``, the commit
before the change, by the same rule with ``RTL_DIR`` and ``WORK_DIR`` set to
a copy of it. The two netlists differ, so the layout of the small build on
``fa06861`` does not stand for this RTL, and the small build whole was not
laid out again. Both runs meet the estimate and miss by the ideal clock on
front-end paths, whose RTL is the same in both, so the difference between
them comes from synthesis and not from the change.

.. list-table:: Small build whole, ``make build/synth/small/sy_dsp/run.ok``
   :header-rows: 1

   * - RTL
     - Worst path
     - Slack (ps)
     - Estimate (ps)
     - Cells
   * - ``1e6d20c``
     - ``u_dispatch.ex_pkt_q[376]`` to ``u_fetch.fetch_line_q[9]``
     - -430.7
     - 49.9
     - 165,441
   * - ``213c6e0``
     - ``u_fetch.fb_count_q[2]`` to ``u_fetch.u_pa.u_loop.loop_q[54]``
     - -326.4
     - 8.3
     - 165,560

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

Both passed at ``make gates SIM_FLAGS="--timescale 1ns/1ps --threads 2"`` on
the small-build netlist that the synthesis rule of ``make synth`` writes for
the RTL of ``fa06861`` (163,416 cells), with the testbenches of the same
commit. The ``fir`` test ran 28,257 cycles with the MAC slot busy in 16,384
of the 16,652 kernel cycles (98.4%) and no error, and the reset check saw
every control output known in every cycle checked. The figures of the
``fir`` run are the same as on ``ce7065b``.

To show that the twin compares the ports, one inverter that drives
``m_axi_req_o[27]`` was replaced by a buffer in a copy of the ``d20d0db``
netlist. The ``fir`` test then failed on the first cycle after reset with a
port mismatch, although the test itself makes no access on the master port.
The copy was run by hand and is not part of a target.

Failing paths
-------------

Every failing path below is left to the RTL. The clock was not relaxed and no
exception was added for any of them.

The failing endpoints of each run of ``make synth`` on ``fa06861`` are read
from its ``endpoints.rpt`` and grouped by the instance that holds the
endpoint: the top-level unit, or for fetch and vector issue the submodule
below it. For each group the table gives its worst endpoint, the start of
that path, the slack by the ideal clock and the number of failing endpoints
in the group. On ``ce7065b`` the same endpoints were grouped by pipeline
stage, so the counts of the two commits compare only in total.

.. list-table:: Failing endpoints by the ideal clock, ``make synth`` on ``fa06861``
   :header-rows: 1

   * - Run
     - Group
     - Worst endpoint
     - Start
     - Slack (ps)
     - Failing endpoints
   * - small ``sy_dsp``
     - ``u_fetch.u_pa``
     - ``u_fetch.u_pa.u_loop.saved_q[165]``
     - ``u_fetch.fb_head_q[2]``
     - -429.0
     - 1,546
   * - small ``sy_dsp``
     - ``u_fetch``
     - ``u_fetch.fetch_line_q[3]``
     - ``u_dispatch.ex_pkt_q[371]``
     - -330.8
     - 265
   * - small ``sy_dsp``
     - ``u_fetch.u_itcm``
     - ITCM macro ``addr_in[7]`` (bank 0, column 0)
     - ``u_dispatch.ex_pkt_q[371]``
     - -313.3
     - 72
   * - small ``sy_dsp``
     - ``u_vq``
     - ``u_vq.entry_q[1][387]``
     - ``u_dispatch.ex_pkt_q[371]``
     - -257.7
     - 136
   * - small ``sy_dsp``
     - ``u_dma_slave``
     - ``u_dma_slave.rd_ax_q[13]``
     - ``u_fetch.fb_head_q[2]``
     - -242.7
     - 99
   * - small ``sy_dsp``
     - ``u_sls``
     - ``u_sls.u_axi_master.w_q[72]``
     - ``u_dispatch.ex_pkt_q[371]``
     - -227.9
     - 132
   * - small ``sy_dsp``
     - ``u_ctrl``
     - ``u_ctrl.loop_q[68]``
     - ``u_fetch.fb_head_q[2]``
     - -210.5
     - 367
   * - small ``sy_dsp``
     - ``u_branch``
     - ``u_branch.target_q[31]``
     - ``u_dispatch.ex_pkt_q[371]``
     - -198.9
     - 14
   * - small ``sy_dsp``
     - ``u_scalar_rf``
     - ``u_scalar_rf.data_q[127]``
     - ``u_scalar_rf.win_q[135]``
     - -198.8
     - 111
   * - small ``sy_dsp``
     - ``u_dispatch``
     - ``u_dispatch.ex_pkt_q[120]``
     - ``u_fetch.fb_head_q[2]``
     - -124.1
     - 405
   * - small ``sy_dsp``
     - ``u_vissue``
     - ``u_vissue.vreg_q[10][95]``
     - ``u_vissue.v1_alu_ctrl_q[23]``
     - -123.1
     - 100
   * - small ``sy_dsp``
     - ``u_vlsu``
     - ``u_vlsu.eng_addr_q[15][14]``
     - ``u_vlsu.eng_slot_q``
     - -91.9
     - 19
   * - small ``sy_dsp``
     - ``u_vissue.u_vmac``
     - ``u_vissue.u_vmac.acc_q[0][37]``
     - ``u_vissue.u_vmac.v3_partial_q[0]``
     - -22.0
     - 70
   * - large ``sy_dsp``
     - ``u_fetch.u_pa``
     - ``u_fetch.u_pa.u_loop.saved_q[144]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -385.7
     - 5,457
   * - large ``sy_dsp``
     - ``u_fetch``
     - ``u_fetch.fetch_line_q[6]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -343.0
     - 1,164
   * - large ``sy_dsp``
     - ``u_fetch.u_itcm``
     - ITCM macro ``addr_in[6]`` (bank 0, column 0)
     - ``u_dispatch.ex_pkt_q[472]``
     - -299.0
     - 166
   * - large ``sy_dsp``
     - ``u_vq``
     - ``u_vq.entry_q[2][387]``
     - ``u_scalar_rf.data_q[167]``
     - -247.8
     - 623
   * - large ``sy_dsp``
     - ``u_ctrl``
     - ``u_ctrl.loop_q[96]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -211.6
     - 105
   * - large ``sy_dsp``
     - ``u_dma_slave``
     - ``u_dma_slave.rd_ax_q[19]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -151.9
     - 262
   * - large ``sy_dsp``
     - ``u_dispatch``
     - ``u_dispatch.ex_pkt_q[369]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -148.3
     - 294
   * - large ``sy_dsp``
     - ``u_vlsu``
     - ``u_vlsu.eng_addr_q[107][17]``
     - ``u_vq.rd_ptr_q[0]``
     - -104.0
     - 166
   * - large ``sy_dsp``
     - ``u_vissue.u_vmac``
     - ``u_vissue.u_vmac.acc_q[4][190]``
     - ``u_vissue.u_vmac.v3_acc_q[144]``
     - -90.1
     - 1,800
   * - large ``sy_dsp``
     - ``u_branch``
     - ``u_branch.target_q[24]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -82.0
     - 28
   * - large ``sy_dsp``
     - ``u_scalar_rf``
     - ``u_scalar_rf.keep_q[6]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -74.9
     - 69
   * - large ``sy_dsp``
     - ``u_sls``
     - ``u_sls.u_axi_master.w_q[35]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -49.6
     - 113
   * - large ``sy_dsp``
     - ``u_pred_rf``
     - ``u_pred_rf.preds_q[6]``
     - ``u_dispatch.ex_pkt_q[472]``
     - -18.4
     - 4
   * - large ``sy_fetch``
     - ``u_pa``
     - ``u_pa.u_loop.loop_q[53]``
     - ``fb_head_q[0]``
     - -49.5
     - 36
   * - large ``sy_fetch``
     - ``u_itcm``
     - ITCM macro ``addr_in[7]`` (bank 0, column 0)
     - ``redirect_i[68]``
     - -20.1
     - 16
   * - large ``sy_dispatch``
     - ``sy_dispatch``
     - ``ex_pkt_q[1206]``
     - ``pkt_i[417]``
     - -57.6
     - 13
   * - large ``sy_vissue``
     - ``u_vmac``
     - ``u_vmac.v2_low0_q[873]``
     - ``u_vmac.v1_x0_q[592]``
     - -202.9
     - 45
   * - large ``sy_vlsu``
     - ``sy_vlsu``
     - ``eng_addr_q[105][17]``
     - ``op_i[3]``
     - -127.0
     - 227
   * - large ``sy_dtcm``
     - ``g_bank``
     - ``g_bank[7].u_bank.u_ram.g_macros.g_rows.row_q[0]``
     - ``dma_rd_req_i[2]``
     - -282.4
     - 56

In all, 3,336 of the 26,120 endpoints of the small build and 10,251 of the
107,525 of the large build fail by the ideal clock, against 9,211 and 21,327
on ``ce7065b``. Of these, 2,793 in the small build start at the fetch buffer
head pointer ``u_fetch.fb_head_q``, and 7,930 in the large build at the
dispatch packet register ``u_dispatch.ex_pkt_q``. Their paths fan out across
packet assembly, the fetch line select, the ITCM request, the vector queue
and the registers loaded at commit. On the worst large path five nets drive
17 to 57 pins, with slews up to 292 ps, and on the worst small path five nets
drive 16 to 30 pins. Both whole builds meet by the layout estimate (4.6 ps
small, 76.4 ps large), so we read these failures as fan-out that the estimate
buffers, but the small build keeps only 4.6 ps of that margin.

The unit runs that miss by the ideal clock all meet the estimate:

- ``sy_dispatch`` (estimate 1.7 ps) runs through three gates that drive 30 to
  33 pins.
- ``sy_vissue`` (estimate 2.1 ps) misses on the MAC product split from V1 to
  V2, whose path holds four nets of 14 to 20 pins with slews near 200 ps.
- ``sy_dtcm`` (estimate 35.1 ps) misses from the DMA read request through one
  gate that drives 77 pins.
- ``sy_vlsu`` (estimate 18.7 ps) misses from ``op_i`` to the strided address
  sets, with the same worst path and slack as on ``ce7065b``.
- ``sy_fetch`` (estimate 46.9 ps) misses from the fetch buffer head pointer to
  the loop register ``u_pa.u_loop.loop_q``. No net on that path drives more
  than 10 pins, so this miss comes from logic depth, about 50 gates between
  the two registers. The same holds for the four-slot fetch (-165.4 ps by the
  ideal clock, 52.6 ps by the estimate).

What was not run
----------------

- ``make pnr`` and ``make equiv`` over every block were not run as single make
  calls. Each block was run through its own make target of the same rule, and
  the two targets were then called with ``PNR_BLOCKS`` set to the blocks of
  ``fa06861``. ``make synth`` on ``fa06861`` ran as one call.
- The blocks whose RTL did not change after ``ce7065b`` were not laid out or
  proved again on ``fa06861``. Of the large blocks, only ``sy_pred_rf``,
  ``sy_salu``, ``sy_branch``, the three changed front-end blocks and the two
  vector issue blocks have been proved in the two steps.
- The small build whole was not laid out or proved again on ``0081d73``, and
  the large build whole was not synthesized on it. On ``7a127e6`` neither
  whole build and only the fetch runs named above were run, and the whole
  fetch at four slots was not laid out.
- After the split of the strided address expansion (``e50914f``) only the
  large ``sy_vlsu``, the small build whole and the reduced ``sy_vlsu`` were
  synthesized, and only the reduced ``sy_vlsu`` was laid out. Neither the
  large build whole nor ``make equiv`` ran on it.
- The large ``sy_vlsu``, the fetch buffer and line select at eight slots, and
  the vector register file at full size have no layout in the large build.
  Nor has the MAC at full size, which holds the VMACB lane select with 64
  lanes since ``ad277ef``.
- After the MAC select moved, only the issue stage and the MAC with 128-bit
  vectors were laid out and proved. The small build whole was synthesized but
  not laid out.
- No layout was checked by a DRC deck beyond the router's own checks, and no
  LVS was run. The netlist checks ran on the synthesized netlist, not on the
  routed one.
- The fakeram macros have a single library, so their timing at the fast
  corner is that of the slow one.
