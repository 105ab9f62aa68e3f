+incdir+../../../rtl/pkg
../../../rtl/pkg/sy_pkg.sv
../../../rtl/vector/sy_vq.sv
tb_vq.sv
