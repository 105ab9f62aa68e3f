Timing
======

The core runs on one clock, ``clk_i``, at 425 MHz (2,353 ps), on ASAP7 with
the fakeram macros behind ``sy_ram_sp``. Synthesis times the netlist at the
slow corner (SS, RVT cells, 0.63 V, 100 C). Layout times every block at the
slow corner (WC) and at the fast corner (BC: FF, 0.77 V, 25 C). The fakeram
macros have a single library, so the same macro timing is used at both
corners.

Every figure in this note was measured on the RTL of commit ``d20d0db`` with
the flow of commit ``031e541``, by the make target that each table names. The
RTL merged after ``d20d0db`` has not been synthesized or laid out here.

Constraints
-----------

One SDC, ``syn/sy_dsp.sdc``, serves synthesis and layout of every block.

- ``clk_i`` has a period of 2,353 ps. No other clock is defined.
- Every data input has a maximum delay of 30% of the period (706 ps) and a
  minimum delay of 0. Every output has a maximum delay of 706 ps and a minimum
  delay of 0, so an output must be stable from the clock edge (hold) and must
  be valid 706 ps before the next edge (setup).
- ``rst_ni`` is a false path, and so are the asynchronous set and clear pins of
  the registers. The reset net has no buffer tree before placement, so only
  data pins are timed until then. The layout drops the exception on the clear
  and preset pins before the clock tree step (``syn/reset_timing.tcl``), and
  from there on the recovery and removal checks of every register are timed
  from the reset synchronizer.
- At the top, ``rst_ni`` stays a false path through layout. It is
  asynchronous and reaches only the reset synchronizer, whose clear arcs would
  otherwise carry its port delay into the removal checks of the whole tree. In
  a unit laid out alone, ``rst_ni`` is the synchronized reset and is timed
  from the clock tree on like any other input.

There are no multicycle paths and no other false paths.

Synthesis
---------

``make synth`` synthesizes the small build whole, the large build whole and the
large build unit by unit, each unit as top with the large parameters that it
declares. The reports of each run are written to
``build/synth/<build>/<unit>/`` and the summary to ``build/synth/summary.txt``.

Two slacks are given for every run:

- *Slack* times the netlist with ideal clocks and wires estimated from fan-out,
  before any repair of wide nets. It reads low on nets with a large fan-out.
- *Estimate* is the synthesis estimate of the layout, with wires, clock tree
  and port buffers. Synthesis trades all time beyond it for area, so a met run
  shows a few ps here.

.. list-table:: Whole builds, ``make synth`` (runs of ``build/synth/small/sy_dsp`` and ``build/synth/large/sy_dsp``)
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Slack (ps)
     - Estimate (ps)
     - Run time
   * - small
     - 166,335
     - 23,597
     - 16
     - 60,568
     - -405.3
     - 25.5
     - 1 min 32 s (4 threads)
   * - large
     - 1,271,502
     - 93,330
     - 80
     - 269,224
     - -498.8
     - -13.6
     - 50 min 42 s (2 threads, 12 min of CPU)

The large build whole completed in 3.7 GB. The run times were taken on a shared
machine with a load average far above its eight cores, so they give the wall
time of that day and not that of the tool.

Both whole builds have the same worst path by the ideal clock, from the fetch
buffer head pointer (``u_fetch.fb_head_q``) through the fetch buffer select.
In the large build it ends at the ITCM macro address pins (-498.8 ps), and in
the small build at the loop-control snapshot ``u_fetch.u_pa.u_loop.saved_q``
(-405.3 ps). By the layout estimate, the small build meets with 25.5 ps and the
large build misses by 13.6 ps, on the path from ``u_fetch.u_pa.pc_q[3]`` to
``u_fetch.u_pa.target_in_body_q``.

All 19 runs of ``make synth`` completed. They took 27 minutes of CPU in all,
12 of them for the large build whole.

.. list-table:: Large build unit by unit, ``make synth``
   :header-rows: 1

   * - Unit
     - Worst path start
     - Worst path end
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Macros
   * - ``sy_fetch``
     - ``u_pa.pc_q[27]``
     - ``u_pa.target_in_body_q``
     - -490.7
     - -260.6
     - 61,146
     - 16
   * - ``sy_dispatch``
     - ``vec_pkt_i[185]``
     - ``ex_pkt_q[86]``
     - -38.4
     - 13.6
     - 14,083
     - 0
   * - ``sy_scalar_rf``
     - ``wr_i[106]``
     - ``keep_q[9]``
     - 1038.4
     - 989.2
     - 6,136
     - 0
   * - ``sy_pred_rf``
     - ``wr_i[24]``
     - ``preds_q[0]``
     - 1532.3
     - 1451.8
     - 49
     - 0
   * - ``sy_salu``
     - ``op_i[42]``
     - ``res_o[28]``
     - -153.1
     - -201.6
     - 3,018
     - 0
   * - ``sy_branch``
     - ``op_i[159]``
     - ``pred_wr_o[20]``
     - 396.5
     - 254.1
     - 1,439
     - 0
   * - ``sy_sls``
     - ``op_i[48]``
     - ``u_axi_master.w_q[5]``
     - 124.1
     - 5.2
     - 2,740
     - 0
   * - ``sy_vcap``
     - ``valu_i[38]``
     - ``entry_o[387]``
     - 71.8
     - 3.5
     - 3,043
     - 0
   * - ``sy_ctrl``
     - ``cycle_q[0]``
     - ``cycle_q[63]``
     - 94.7
     - 2.4
     - 2,711
     - 0
   * - ``sy_vq``
     - ``rd_ptr_q[2]``
     - ``head_o[363]``
     - 868.9
     - 313.7
     - 24,020
     - 0
   * - ``sy_vissue``
     - ``u_vmac.v1_y1_q[257]``
     - ``u_vmac.v2_product1_q[543]``
     - -218.4
     - -80.7
     - 613,797
     - 0
   * - ``sy_valu``
     - ``a_i[513]``
     - ``result_o[542]``
     - -172.4
     - -136.0
     - 95,147
     - 0
   * - ``sy_vperm``
     - ``body_i[5]``
     - ``result_o[843]``
     - 41.1
     - 23.5
     - 100,052
     - 0
   * - ``sy_vmac``
     - ``v1_y1_q[321]``
     - ``v2_product1_q[670]``
     - -116.1
     - 28.8
     - 230,687
     - 0
   * - ``sy_vlsu``
     - ``op_i[193]``
     - ``eng_addr_q[107][16]``
     - -371.8
     - 60.3
     - 501,018
     - 0
   * - ``sy_dtcm``
     - ``dma_rd_req_i[11]``
     - ``trc_mem_addr_o[112]``
     - 28.1
     - 30.2
     - 18,988
     - 64
   * - ``sy_dma_slave``
     - ``itcm_gnt_i``
     - ``wr_ax_q[19]``
     - 175.2
     - 106.8
     - 5,882
     - 0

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
or with fewer slots:

.. list-table:: Blocks of ``make pnr``
   :header-rows: 1

   * - Block
     - Parameters
     - Cells after synthesis
     - Why
   * - small ``sy_dsp``
     - small build
     - 166,335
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
     - submodules of ``sy_fetch`` (61,146 cells)
   * - ``sy_fetch_pa``
     - large build with ``ISSUE_W=4``
     - 30,539
     - 48,921 cells at ``ISSUE_W=8``
   * - ``sy_valu``, ``sy_vperm``
     - large build with ``VLEN=256``
     - 24,246 and 7,830
     - submodules of ``sy_vissue`` (613,797 cells)
   * - ``sy_vmac``
     - large build with ``VLEN=128``
     - 29,096
     - 57,331 cells at ``VLEN=256``

Two parts of the large build are not laid out at any size. The fetch buffer
and line select of ``sy_fetch`` lie outside its submodules, and the vector
register file and issue stages of ``sy_vissue`` lie outside the VALU, permute
and MAC units. ``sy_vlsu`` has 162,650 cells even with 256-bit vectors, because
its size follows the 16 banks of 128 bits, and is not laid out in the large
build either. All three are laid out in the small build whole.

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
Utilization is the area of the cells and macros over the core area. The
small build whole passes at both corners with 139.5 ps of setup slack at the
slow corner, no DRC violation and no unrouted net.

.. list-table:: Routed blocks, ``make pnr``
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
     - 188,514
     - 16
     - 63,124
     - 47%
     - 139.5
     - 56.1
     - 1002.6
     - 28.3
     - 0
     - 0
     - pass
   * - large ``sy_dispatch``
     - 18,889
     - 0
     - 2,130
     - 55%
     - 204.5
     - 76.0
     - 765.1
     - 17.8
     - 0
     - 0
     - pass
   * - large ``sy_scalar_rf``
     - 9,724
     - 0
     - 1,363
     - 58%
     - 956.6
     - 62.2
     - 1324.4
     - 11.1
     - 0
     - 0
     - pass
   * - large ``sy_pred_rf``
     - 100
     - 0
     - 10
     - 85%
     - 1471.9
     - 16.3
     - 1566.7
     - 5.3
     - 0
     - 0
     - pass
   * - large ``sy_salu``
     - 4,260
     - 0
     - 468
     - 36%
     - -159.7
     - 0.0
     - 401.7
     - 0.0
     - 0
     - 0
     - FAIL
   * - large ``sy_branch``
     - 2,888
     - 0
     - 300
     - 10%
     - 354.3
     - 0.0
     - 658.3
     - 0.0
     - 0
     - 0
     - pass
   * - large ``sy_sls``
     - 4,906
     - 0
     - 574
     - 17%
     - 68.9
     - 42.6
     - 514.6
     - 12.3
     - 0
     - 0
     - pass
   * - large ``sy_vcap``
     - 4,778
     - 0
     - 515
     - 12%
     - 162.8
     - 0.0
     - 557.0
     - 0.0
     - 0
     - 0
     - pass
   * - large ``sy_ctrl``
     - 5,299
     - 0
     - 656
     - 20%
     - 118.4
     - 52.4
     - 543.8
     - 16.5
     - 0
     - 0
     - pass
   * - large ``sy_vq``
     - 29,690
     - 0
     - 4,057
     - 52%
     - 913.0
     - 89.3
     - 1259.9
     - 21.3
     - 0
     - 0
     - pass
   * - large ``sy_dtcm``
     - 72,894
     - 64
     - 97,542
     - 47%
     - -191.5
     - -715.6
     - 322.2
     - -416.7
     - 0
     - 0
     - FAIL
   * - large ``sy_dma_slave``
     - 9,274
     - 0
     - 1,108
     - 61%
     - 657.7
     - 59.8
     - 808.6
     - 14.3
     - 0
     - 0
     - pass
   * - large ``sy_fetch_itcm``
     - 9,066
     - 16
     - 23,433
     - 46%
     - 258.8
     - 82.0
     - 686.8
     - 39.2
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
   * - large-i4 ``sy_fetch_pa``
     - 40,322
     - 0
     - 5,389
     - 54%
     - -148.5
     - 45.2
     - 397.6
     - 19.6
     - 0
     - 0
     - FAIL
   * - large-v256 ``sy_valu``
     - 25,977
     - 0
     - 2,737
     - 48%
     - 42.0
     - 91.4
     - 502.6
     - 43.5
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
     - 34,728
     - 0
     - 4,552
     - 50%
     - 136.8
     - 70.1
     - 894.2
     - 31.5
     - 0
     - 0
     - pass

Three blocks miss. ``sy_salu`` and ``sy_fetch_pa`` miss by their
port-to-port paths at the slow corner. Both are listed under the failing paths below.
Each was laid out once with the flow of this note and is left to the RTL.

``sy_dtcm`` misses too, by -191.5 ps of setup and -715.6 ps of hold at the
slow corner and -416.7 ps of hold at the fast one. After its clock tree step
11,169 endpoints missed hold by up to 777 ps, and hold repair stopped at its
buffer limit with 10,677 buffers inserted, which in turn cost setup.
The worst hold endpoint (``g_bank[0].u_bank.merge_data_q[101]``) sees a clock
latency near 790 ps at the slow corner, and the reset removal paths start at
``rst_ni``, whose minimum delay of 0 is counted from the ideal clock edge.
Where a path starts at a port, the tree latency behind it counts in full
against hold, while in the core the same path starts at a register on the
same tree. The start of the worst data hold path was not traced for this
note. The unit needs port delays that follow the tree latency, which the SDC
does not give yet.

The run times below were taken with two to four threads a block on a
shared machine whose load average stood between 60 and 150 on its eight cores,
so the wall times are far above what a quiet machine gives. The CPU times are
the better guide. The small build whole needed 25 minutes of CPU, and every
large block 6 minutes or less.

.. list-table:: Run time of each layout, from the flow's logs
   :header-rows: 1

   * - Block
     - Wall (min)
     - CPU (min)
   * - small ``sy_dsp``
     - 47.7
     - 25.3
   * - large ``sy_dispatch``
     - 6.5
     - 2.1
   * - large ``sy_scalar_rf``
     - 4.5
     - 1.3
   * - large ``sy_pred_rf``
     - 2.8
     - 0.3
   * - large ``sy_salu``
     - 5.9
     - 0.9
   * - large ``sy_branch``
     - 3.4
     - 0.7
   * - large ``sy_sls``
     - 3.6
     - 0.9
   * - large ``sy_vcap``
     - 2.2
     - 0.8
   * - large ``sy_ctrl``
     - 3.7
     - 0.8
   * - large ``sy_vq``
     - 6.3
     - 2.4
   * - large ``sy_dtcm``
     - 44.9
     - 23.2
   * - large ``sy_dma_slave``
     - 5.1
     - 0.7
   * - large ``sy_fetch_itcm``
     - 9.2
     - 2.3
   * - large ``sy_fetch_align``
     - 1.2
     - 0.4
   * - large-i4 ``sy_fetch_pa``
     - 9.6
     - 4.3
   * - large-v256 ``sy_valu``
     - 13.2
     - 3.3
   * - large-v256 ``sy_vperm``
     - 8.4
     - 2.1
   * - large-v128 ``sy_vmac``
     - 11.3
     - 3.3

Equivalence
-----------

``make equiv`` proves each routed netlist equal to a reference written from the
RTL of its block, with the parameters of its layout. Registers are
matched freely rather than one to one, and every power-up state of the
netlist must act as some power-up state of the RTL. Only a proof passes: a
difference and an undecided proof both fail the target. Macros are compared
at their pins.

.. list-table:: Equivalence of the routed netlists, ``make equiv``
   :header-rows: 1

   * - Block
     - Result
     - Time (s)
   * - small ``sy_dsp``
     - not finished
     - -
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

Every large block was proved equal to its RTL. The proof of the small build
whole ran with four threads and had used 36 minutes of its 60-minute budget
without an answer when this note was written, so it has not passed. The
times above are wall times on the loaded machine, with two threads a proof.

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

Both passed at ``make gates`` on the netlist of ``make synth`` described
above. The ``fir`` test ran 28,257 cycles with the MAC slot busy in 98.4% of
the kernel cycles and no error, and the reset check saw every control output
known in every cycle checked. To show that the twin compares the ports, one
inverter that drives ``m_axi_req_o[27]`` was replaced by a buffer in a copy of
the netlist: the ``fir`` test then failed on the first cycle after
reset with a port mismatch, although the test itself makes no access on the
master port. The copy was run by hand and is not part of a target.

Failing paths
-------------

Every failing path below is left to the RTL. The clock was not relaxed and no
exception was added for any of them.

.. list-table:: Failing paths, ``make pnr`` (routed, extracted)
   :header-rows: 1

   * - Block
     - Start
     - End
     - Corner
     - Slack (ps)
   * - large ``sy_salu``
     - ``op_i[36]``
     - ``res_o[33]``
     - WC setup
     - -159.7
   * - ``sy_fetch_pa`` with four slots
     - ``fb_head_i[2]``
     - ``dly_ok_o``
     - WC setup
     - -148.5
   * - large ``sy_dtcm``
     - not traced
     - ``trc_mem_data_o[1033]``
     - WC setup
     - -191.5
   * - large ``sy_dtcm``
     - not traced
     - ``g_bank[0].u_bank.merge_data_q[101]``
     - WC hold
     - -715.6
   * - large ``sy_dtcm``
     - ``rst_ni``
     - ``g_bank[7].u_bank.merge_q`` (removal)
     - WC hold
     - -191.1
   * - large ``sy_dtcm``
     - not traced
     - ``g_bank[0].u_bank.merge_data_q[101]``
     - BC hold
     - -416.7

``sy_salu`` holds no registers. Alone it is timed from port to port between
the two 30% budgets, which leaves 941 ps, and the 32-bit adder and shifter
paths take longer than that at the slow corner. In the core the SALU sits
between the EX1 operand registers and the scalar write registers with the
whole period.

``sy_fetch_pa``, laid out with four slots, misses by 148.5 ps at the slow
corner on the path from the input ``fb_head_i[2]`` to the output ``dly_ok_o``.
This is the fetch buffer head select that sets the worst paths of synthesis
below, and here it is timed from port to port. The block misses by the
synthesis estimate as well (-265.9 ps, from ``fb_tag_i[45]`` to
``dly_ok_o``).

.. list-table:: Negative estimate, ``make synth``
   :header-rows: 1

   * - Run
     - Start
     - End
     - Estimate (ps)
   * - large ``sy_dsp``
     - ``u_fetch.u_pa.pc_q[3]``
     - ``u_fetch.u_pa.target_in_body_q``
     - -13.6
   * - large ``sy_fetch``
     - ``fb_head_q``
     - ``dly_ok_o``
     - -260.6
   * - large ``sy_fetch_pa``
     - ``fb_head_i``
     - ``dly_ok_o``
     - -500.8
   * - large ``sy_salu``
     - ``op_i[35]``
     - ``res_o[35]``
     - -201.6

The estimates of ``sy_fetch``, ``sy_fetch_pa`` and ``sy_salu`` end or start at
ports, which are timed against the 30% budgets. By the ideal clock, 20,025 of the 104,679 endpoints of the large build whole
and 11,030 of the 25,370 of the small build have a negative slack. The worst
groups, by the start and end registers of their worst path:

.. list-table:: Negative slack by the ideal clock, ``make synth``
   :header-rows: 1

   * - Run
     - Start
     - End
     - Slack (ps)
     - Failing endpoints
   * - large ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ITCM macro address pins
     - -498.8
     - 120
   * - large ``sy_dsp``
     - ``u_scalar_rf.data_q``
     - ITCM macro address pins
     - -493.4
     - 40
   * - large ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ``u_fetch.u_pa.u_loop.saved_q``
     - -443.2
     - 210
   * - large ``sy_dsp``
     - ``u_fetch.u_pa.pc_q``
     - ``u_fetch.u_pa.target_in_body_q``
     - -433.2
     - 1
   * - large ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ``u_vq.entry_q``
     - -387.8
     - 3,296
   * - large ``sy_dsp``
     - ``u_vq.rd_ptr_q``
     - ``u_vlsu.eng_addr_q``
     - -376.7
     - 904
   * - large ``sy_dsp``
     - ``u_vlsu.eng_addr_q``
     - ``u_vlsu.eng_last_q``
     - -321.5
     - 1
   * - large ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ``u_fetch.u_pa.u_loop_buffer.entry_q``
     - -270.8
     - 8,543
   * - small ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ``u_fetch.u_pa.u_loop.saved_q``
     - -405.3
     - 210
   * - small ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ``u_dma_slave.rd_ax_q``
     - -390.1
     - 35
   * - small ``sy_dsp``
     - ``u_fetch.fb_head_q``
     - ``u_fetch.u_pa.queue_q``
     - -344.5
     - 744

Almost every failing endpoint starts at the fetch buffer head pointer, whose
select fans out across the fetch buffer and into the packet assembly, the
loop control, the vector queue and the DMA slave. The ideal-clock figure reads
the unbuffered fan-out, and by the layout estimate the small build meets.

What was not run
----------------

- The small build whole was floorplanned and placed with an earlier state of
  ``syn/config.mk`` that lacked the floorplan hook, which leaves a block of its
  size unchanged. Its first clock tree step ran with a reset hook that also
  timed ``rst_ni`` at the top, and was stopped. The clock tree step and every
  step after it were run again with the hook of this note, by the flow's own
  make call with the variables of ``make pnr``.
- ``make pnr``, ``make equiv`` and ``make synth`` were not run as single make
  calls. Each block was run through its own make target of the same rule,
  one to three at a time, and the summaries were written by the same scripts.
- The large ``sy_vlsu`` and the parts of ``sy_fetch`` and ``sy_vissue`` named
  above have no layout in the large build.
- No layout was checked by a DRC deck beyond the router's own checks, and no
  LVS was run. The netlist checks ran on the synthesized netlist, not on the
  routed one.
- The fakeram macros have a single library, so their timing at the fast
  corner is that of the slow one.
