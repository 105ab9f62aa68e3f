Timing
======

The core runs on one clock, ``clk_i``, at 425 MHz (2,353 ps). We close timing
at the ASAP7 slow corner (SS, RVT cells, 0.63 V, 100 C) with the fakeram
macros behind ``sy_ram_sp``. ``make synth`` takes the small build whole and the
large build unit by unit, each unit as top with the large parameters that it
declares. The reports of each run are written to
``build/synth/<build>/<unit>/`` and the summary to ``build/synth/summary.txt``.

Every figure in this note was measured by ``make synth`` on the RTL of commit
``c004dbd``, with the constraints in ``syn/sy_dsp.sdc``. All 18 runs completed.
A second ``make synth`` on the same RTL wrote the same summary, so the figures
repeat from run to run.

Constraints
-----------

- Every data input arrives at most 30% of the period (706 ps) after the edge
  and every output is due 30% of the period before the next one. The minimum
  delays are 0.
- ``rst_ni`` is a false path, and so are the asynchronous set and clear pins of
  the registers. The reset tree is not buffered before placement, so only data
  pins are timed until it is built.

Reading the figures
-------------------

Two slacks are given for every run:

- *Slack* times the netlist with ideal clocks and wires estimated from fan-out,
  before any repair of wide nets. It reads low on nets with a large fan-out.
- *Estimate* is the synthesis estimate of the layout, with wires, clock tree
  and port buffers. Synthesis trades all time beyond it for area, so a met run
  shows a few ps here.

A run is counted as failing when either figure is negative.

``endpoints.rpt`` in each run folder lists every timed endpoint with the slack
of its worst path and the start of that path. The stage lines and the failing
paths below are read from it, so a stage is given by the worst endpoint of its
destination registers and the start of that endpoint's worst path.

Note that ``sy_salu``, ``sy_valu``, ``sy_vperm`` and ``sy_vcap`` hold no
registers. Alone they are timed from port to port between the two 30% budgets,
which leaves 941 ps, so they read much tighter than they sit in the core. The
stage lines give their real budget.

Small build
-----------

.. list-table:: Small build, ``make synth`` at ``c004dbd``
   :header-rows: 1

   * - Unit
     - Worst path start
     - Worst path end
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Macros
   * - ``sy_dsp``
     - ``u_scalar_rf.data_q[75]``
     - ``u_fetch.fetch_line_q[2]``
     - -445.6
     - 87.7
     - 166,530
     - 16

The small build holds 23,556 registers, eight ``fakeram7_2048x39`` (DTCM) and
eight ``fakeram_256x128`` (ITCM). Its latest path by the layout estimate runs
from ``u_fetch.u_pa.queue_q[162]`` to ``u_dispatch.ex_pkt_q[726]``.

Of the 25,329 endpoints, 9,377 have a negative slack. Almost all of them start
at two registers, 8,013 at ``u_fetch.u_pa.pc_q[12]`` and 1,174 at the scalar
write registers ``u_scalar_rf.data_q``. Both paths run through nets of large
fan-out, which the estimate buffers, and by the estimate the build meets.

Large build
-----------

.. list-table:: Large build, ``make synth`` at ``c004dbd``
   :header-rows: 1

   * - Unit
     - Worst path start
     - Worst path end
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Macros
   * - ``sy_fetch``
     - ``u_pa.pc_q[0]``
     - ``u_pa.target_in_body_q``
     - -381.6
     - -327.6
     - 61,387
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
     - 1,038.4
     - 989.2
     - 6,136
     - 0
   * - ``sy_pred_rf``
     - ``wr_i[24]``
     - ``preds_q[0]``
     - 1,532.3
     - 1,451.8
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

Tightest stages
---------------

Each line gives the worst endpoint of the stage from the ``endpoints.rpt`` of
``make synth`` at ``c004dbd``. Paths that cross units come from the small
build, which is the only whole netlist.

- EX1 operand select and SALU into the scalar write registers (small,
  ``u_dispatch.ex_pkt_q[270]`` to ``u_scalar_rf.data_q[159]``): -72.5 ps.
- Scalar write register through the read bypass to the F0 line address
  (small, ``u_scalar_rf.data_q[75]`` to ``u_fetch.fetch_line_q[2]``):
  -445.6 ps. The same start reaches the ITCM macro address pins at -418.0 ps
  and ``u_dispatch.ex_pkt_q[464]`` at -247.5 ps.
- VALU stage (``u_vissue.v1_alu_a_q`` to ``u_vissue.vreg_q``): -11.7 ps in
  the small build and 496.2 ps in the large ``sy_vissue``.
- Strided engine address to its last-pick flag (``eng_addr_q`` to
  ``eng_last_q``): 116.1 ps in the small build and -109.9 ps in the large
  ``sy_vlsu``.
- Accumulate into the accumulator registers (``acc_q``): -55.1 ps in the small
  build from ``u_vissue.u_vmac.v3_partial_q[99]``, and 696.2 ps in the large
  ``sy_vissue`` from ``u_vmac.v3_acc_q[2448]``.

Failing paths
-------------

These paths still fail at ``c004dbd``. Each row gives the worst endpoint of a
failing stage and the number of endpoints in that stage with a negative slack,
from the ``endpoints.rpt`` of ``make synth``.

.. list-table:: Negative slack, ``make synth`` at ``c004dbd``
   :header-rows: 1

   * - Run
     - Start
     - End
     - Slack (ps)
     - Failing endpoints
   * - small ``sy_dsp``
     - ``u_scalar_rf.data_q[75]``
     - ``u_fetch.fetch_line_q[2]``
     - -445.6
     - 1,174
   * - small ``sy_dsp``
     - ``u_fetch.u_pa.pc_q[12]``
     - ``u_fetch.u_pa.u_loop.pend_seq_q[14]``
     - -384.2
     - 8,013
   * - small ``sy_dsp``
     - ``u_dispatch.ex_pkt_q[270]``
     - ``u_scalar_rf.data_q[159]``
     - -72.5
     - 6
   * - small ``sy_dsp``
     - ``u_vissue.u_vmac.v3_partial_q[99]``
     - ``u_vissue.u_vmac.acc_q[0][185]``
     - -55.1
     - 143
   * - small ``sy_dsp``
     - ``u_vissue.u_vmac.v1_y1_q[81]``
     - ``u_vissue.u_vmac.v2_product1_q[190]``
     - -51.3
     - 20
   * - small ``sy_dsp``
     - ``u_vissue.v1_alu_a_q[2]``
     - ``u_vissue.vreg_q[10][0]``
     - -11.7
     - 21
   * - large ``sy_fetch``
     - ``u_pa.pc_q[0]``
     - ``u_pa.target_in_body_q``
     - -381.6
     - 1,475
   * - large ``sy_fetch``
     - ``commit_i[135]``
     - ``u_pa.u_loop.saved_q[19]``
     - -216.8
     - 11
   * - large ``sy_dispatch``
     - ``vec_pkt_i[185]``
     - ``ex_pkt_q[86]``
     - -38.4
     - 8
   * - large ``sy_dispatch``
     - ``pkt_i[417]``
     - ``ex_pkt_q[722]``
     - -34.9
     - 10
   * - large ``sy_salu``
     - ``op_i[42]``
     - ``res_o[28]``
     - -153.1
     - 27
   * - large ``sy_vissue``
     - ``u_vmac.v1_y1_q[257]``
     - ``u_vmac.v2_product1_q[543]``
     - -218.4
     - 482
   * - large ``sy_valu``
     - ``a_i[513]``
     - ``result_o[542]``
     - -172.4
     - 1,030
   * - large ``sy_vmac``
     - ``v1_y1_q[321]``
     - ``v2_product1_q[670]``
     - -116.1
     - 276
   * - large ``sy_vlsu``
     - ``op_i[193]``
     - ``eng_addr_q[107][16]``
     - -371.8
     - 512
   * - large ``sy_vlsu``
     - ``eng_addr_q[27][6]``
     - ``eng_last_q``
     - -109.9
     - 1

In the small build, the 1,174 endpoints behind ``u_scalar_rf.data_q``
include the F0 line address, the ITCM macro pins, the fetch buffer tags,
``u_dispatch.ex_pkt_q`` (580 endpoints) and ``u_vq.entry_q`` (135 endpoints).
The 8,013 behind ``u_fetch.u_pa.pc_q[12]`` reach the loop control, the packet
queue, the fetch buffer, the loop buffer and registers in ``u_ctrl`` and
``u_dma_slave``. The MAC product stage fails from the V1 operand copies
(``v1_y1_q``, ``v1_y0_q`` and ``v1_x1_q`` in the small build and in the large
``sy_vmac``, and ``v1_x0_q`` as well in the large ``sy_vissue``). In the large
``sy_valu``, the failing endpoints start at ``right_count_i`` (600, worst
-170.9 ps), ``b_i`` (288, worst -108.8 ps), ``a_i`` (135), ``major_i`` (6) and
``body_i`` (1).

Four runs also miss by the layout estimate:

.. list-table:: Negative estimate, ``make synth`` at ``c004dbd``
   :header-rows: 1

   * - Run
     - Start
     - End
     - Estimate (ps)
   * - large ``sy_fetch``
     - ``fb_head_q[2]``
     - ``dly_ok_o``
     - -327.6
   * - large ``sy_salu``
     - ``op_i[35]``
     - ``res_o[35]``
     - -201.6
   * - large ``sy_valu``
     - ``b_i[544]``
     - ``result_o[559]``
     - -136.0
   * - large ``sy_vissue``
     - ``u_vmac.v3_acc_q[529]``
     - ``trc_acc_data_o[575]``
     - -80.7

Every other run meets by the estimate, among them the small ``sy_dsp`` at
87.7 ps.
