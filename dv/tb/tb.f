tb_axi_master.sv
tb_axi_memory.sv
tb_commit_monitor.sv
tb_port_checks.sv
tb_itcm_checks.sv
tb_vbank_checks.sv
tb_vdrain_checks.sv
tb_macro_checks.sv
tb_control.sv
tb_top.sv
