+incdir+../../../rtl/pkg
../../../rtl/pkg/sy_pkg.sv
../../../rtl/vector/sy_valu_adder.sv
../../../rtl/vector/sy_valu_decode.sv
../../../rtl/vector/sy_valu_word.sv
../../../rtl/vector/sy_valu.sv
tb_valu.sv
