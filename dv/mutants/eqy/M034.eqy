# The fetch buffer count is FB_AW + 1 bits wide, so the wider cast of the
# kept-line constant is truncated to the same value on assignment. The ITCM
# is cut to 256 bytes so that its RAM is built from flops, and the changed
# line does not depend on the ITCM size.
[gold]
read_slang -DSYNTHESIS -I gold/pkg -G ITCM_BYTES=256 gold/pkg/sy_pkg.sv gold/common/sy_ram_sp.sv gold/fetch/sy_fetch_align.sv gold/fetch/sy_fetch_itcm.sv gold/fetch/sy_fetch_loop.sv gold/fetch/sy_loop_buffer.sv gold/fetch/sy_fetch_pa.sv gold/fetch/sy_fetch.sv --top sy_fetch
prep -top sy_fetch

[gate]
read_slang -DSYNTHESIS -I gate/pkg -G ITCM_BYTES=256 gate/pkg/sy_pkg.sv gate/common/sy_ram_sp.sv gate/fetch/sy_fetch_align.sv gate/fetch/sy_fetch_itcm.sv gate/fetch/sy_fetch_loop.sv gate/fetch/sy_loop_buffer.sv gate/fetch/sy_fetch_pa.sv gate/fetch/sy_fetch.sv --top sy_fetch
prep -top sy_fetch

[strategy simple]
use sat
depth 1
