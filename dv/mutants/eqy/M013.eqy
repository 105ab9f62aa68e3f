# The master's busy output feeds only assertions of the load-store unit, so
# with assertions compiled out the unit is the same with and without the fault.
[gold]
read_slang -DSYNTHESIS -I gold/pkg gold/pkg/sy_pkg.sv gold/pkg/sy_axi_pkg.sv gold/scalar/sy_axi_master.sv gold/scalar/sy_sls.sv --top sy_sls
prep -top sy_sls

[gate]
read_slang -DSYNTHESIS -I gate/pkg gate/pkg/sy_pkg.sv gate/pkg/sy_axi_pkg.sv gate/scalar/sy_axi_master.sv gate/scalar/sy_sls.sv --top sy_sls
prep -top sy_sls

[strategy simple]
use sat
depth 10
