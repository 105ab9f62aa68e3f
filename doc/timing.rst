Timing
======

The core runs on one clock, ``clk_i``, at 425 MHz (2,353 ps). We close timing
at the ASAP7 slow corner (SS, RVT cells, 0.63 V, 100 C) with the fakeram
macros behind ``sy_ram_sp``. ``make synth`` takes the small build whole and the
large build unit by unit, each unit as top with the large parameters that it
declares. Every figure below was measured by ``make synth`` with the
constraints in ``syn/sy_dsp.sdc``. The reports of each run are written to
``build/synth/<build>/<unit>/`` and the summary to ``build/synth/summary.txt``.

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

Note that ``sy_salu``, ``sy_valu``, ``sy_vperm`` and ``sy_vcap`` hold no
registers. Alone they are timed from port to port between the two 30% budgets,
which leaves 941 ps, so they read much tighter than they sit in the core. The
stage lines below give their real budget.

Small build
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path start
     - Worst path end
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Macros
   * - ``sy_dsp``
     - ``u_fetch.u_pa.pc_q[29]``
     - ``u_fetch.u_pa.queue_q[245]``
     - -398.7
     - -34.0
     - 161,736
     - 16

The small build holds 21,777 registers, eight ``fakeram7_2048x39`` (DTCM) and
eight ``fakeram_256x128`` (ITCM).

Large build
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path start
     - Worst path end
     - Slack (ps)
     - Estimate (ps)
     - Cells
     - Macros
   * - ``sy_fetch``
     - ``fb_head_q[2]``
     - ``u_pa.loop_q[170]``
     - -229.6
     - -278.0
     - 58,217
     - 16
   * - ``sy_dispatch``
     - ``redirect_i[68]``
     - ``ex_pkt_q[719]``
     - -40.9
     - 15.1
     - 14,059
     - 0
   * - ``sy_scalar_rf``
     - ``wr_i[49]``
     - ``regs_q[32]``
     - 194.6
     - 225.6
     - 6,781
     - 0
   * - ``sy_pred_rf``
     - ``wr_i[24]``
     - ``preds_q[0]``
     - 1,532.3
     - 1,451.8
     - 49
     - 0
   * - ``sy_salu``
     - ``op_i[37]``
     - ``res_o[23]``
     - -117.8
     - -176.8
     - 3,177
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
     - 43.7
     - 16.7
     - 2,747
     - 0
   * - ``sy_vq``
     - ``rd_ptr_q[2]``
     - ``head_o[363]``
     - 868.9
     - 313.7
     - 24,020
     - 0
   * - ``sy_vissue``
     - ``u_vmac.v1_a_q[385]``
     - ``u_vmac.v2_product0_q[798]``
     - -166.0
     - -47.1
     - 596,978
     - 0
   * - ``sy_valu``
     - ``a_i[0]``
     - ``result_o[15]``
     - -249.9
     - -188.9
     - 95,776
     - 0
   * - ``sy_vperm``
     - ``body_i[5]``
     - ``result_o[843]``
     - 41.1
     - 23.5
     - 100,052
     - 0
   * - ``sy_vmac``
     - ``v1_ctrl_q[22]``
     - ``v2_product1_q[1822]``
     - -150.2
     - 31.9
     - 231,737
     - 0
   * - ``sy_vlsu``
     - ``op_i[180]``
     - ``eng_last_q``
     - -765.9
     - -167.5
     - 521,719
     - 0
   * - ``sy_dtcm``
     - ``dma_rd_req_i[7]``
     - ``g_bank[3].u_bank.u_ram.g_macros.g_rows.row_q[0]``
     - -33.8
     - 42.2
     - 22,158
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

These paths were timed again on the netlists that ``make synth`` wrote, with
the same constraints and ideal clocks. Paths that cross units come from the
small build, which is the only whole netlist.

- EX1 register read, operand select and ALU (small, ``u_dispatch.ex_pkt_q`` to
  ``u_scalar_rf.regs_q``): -173.7 ps. The worst path runs through the 17x17
  multiplier of ``sy_salu``, not the 32-bit add.
- Branch condition to F0 address to ITCM (small, ``u_dispatch.ex_pkt_q`` to
  ``ce_in`` of an ITCM macro): -112.5 ps. The condition is a ``.new``
  predicate from the same SALU result.
- VALU stage with the shuffle (``v1_a_q`` to ``vreg_q``): -171.7 ps in the
  small build and 772.2 ps in the large ``sy_vissue``.
- Bank arbitration to issue hold (small, ``u_vlsu.slot_pend_q[0]`` to
  ``u_vlsu.eng_last_q``): -52.7 ps.
- 48-bit accumulate (``u_vmac.v3_ctrl_q`` to ``u_vmac.acc_q``): -335.7 ps in
  the small build and 631.0 ps in the large ``sy_vissue``.

Runs that did not synthesize
----------------------------

With ``rtl/sy_dsp.f`` as it stands, ``sy_dsp`` and ``sy_fetch`` stop at
elaboration, because the list does not name ``fetch/sy_fetch_loop.sv``. When
the figures above were taken, the list also lacked ``sy_fetch_align``,
``sy_fetch_itcm``, ``sy_fetch_pa``, ``sy_valu_lane`` and ``sy_dma_fifo``, so
they were measured with ``SYNTH_LIST`` naming every source under ``rtl/`` but
the simulation models. ``sy_fetch``, ``sy_ctrl``, ``sy_branch``, ``sy_vcap``,
``sy_vlsu`` and ``sy_dtcm`` have changed since and must be measured again.
