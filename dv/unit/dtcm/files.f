+incdir+../../../rtl/pkg
../../../rtl/pkg/sy_pkg.sv
../../../rtl/pkg/sy_axi_pkg.sv
../../../rtl/sim/sy_fakeram_model.sv
../../../rtl/sim/fakeram_256x128.sv
../../../rtl/sim/fakeram_256x64.sv
../../../rtl/sim/fakeram7_2048x39.sv
../../../rtl/sim/fakeram7_256x32.sv
../../../rtl/common/sy_ram_sp.sv
../../../rtl/mem/sy_tcm_bank.sv
../../../rtl/mem/sy_dtcm.sv
../../../rtl/mem/sy_vlsu_expand.sv
../../../rtl/mem/sy_vlsu.sv
../../../rtl/mem/sy_dma_fifo.sv
../../../rtl/mem/sy_dma_slave.sv
