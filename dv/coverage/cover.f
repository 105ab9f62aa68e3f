tb_cover.sv
