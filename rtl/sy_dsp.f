+incdir+pkg
pkg/sy_pkg.sv
pkg/sy_axi_pkg.sv

common/sy_ram_sp.sv
common/sy_rst_sync.sv
common/sy_sync.sv

fetch/sy_fetch_align.sv
fetch/sy_fetch_itcm.sv
fetch/sy_fetch_loop_state.sv
fetch/sy_fetch_loop.sv
fetch/sy_fetch_lookup.sv
fetch/sy_fetch_predecode.sv
fetch/sy_fetch_queue.sv
fetch/sy_fetch_pa.sv
fetch/sy_fetch_follow.sv
fetch/sy_fetch.sv
fetch/sy_loop_buffer.sv

decode/sy_decode.sv
decode/sy_dispatch.sv

scalar/sy_axi_master.sv
scalar/sy_branch.sv
scalar/sy_pred_rf.sv
scalar/sy_salu.sv
scalar/sy_scalar_rf.sv
scalar/sy_sls.sv
scalar/sy_vcap.sv

vector/sy_valu_adder.sv
vector/sy_valu_decode.sv
vector/sy_valu_word.sv
vector/sy_valu.sv
vector/sy_vissue_rf.sv
vector/sy_vissue_stage.sv
vector/sy_vissue.sv
vector/sy_vmac.sv
vector/sy_vperm.sv
vector/sy_vq.sv

mem/sy_dma_fifo.sv
mem/sy_dma_slave.sv
mem/sy_dtcm.sv
mem/sy_tcm_bank.sv
mem/sy_vlsu_expand.sv
mem/sy_vlsu.sv

ctrl/sy_ctrl.sv

sy_dsp.sv
