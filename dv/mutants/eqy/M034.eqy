# The fetch buffer count is FB_AW + 1 bits wide, so the wider cast of the
# kept-line constant is truncated to the same value on assignment. The
# submodules are black boxes, because the changed line is in the top of fetch
# and reads none of their state.
[gold]
read_slang -DSYNTHESIS -I gold/pkg -G ITCM_BYTES=256 gold/pkg/sy_pkg.sv gold/common/sy_ram_sp.sv gold/fetch/sy_fetch_align.sv gold/fetch/sy_fetch_itcm.sv gold/fetch/sy_fetch_loop_state.sv gold/fetch/sy_fetch_loop.sv gold/fetch/sy_fetch_lookup.sv gold/fetch/sy_loop_buffer.sv gold/fetch/sy_fetch_predecode.sv gold/fetch/sy_fetch_queue.sv gold/fetch/sy_fetch_pa.sv gold/fetch/sy_fetch_follow.sv gold/fetch/sy_fetch.sv --blackboxed-module sy_fetch_pa --blackboxed-module sy_fetch_itcm --blackboxed-module sy_fetch_align --top sy_fetch
prep -top sy_fetch

[gate]
read_slang -DSYNTHESIS -I gate/pkg -G ITCM_BYTES=256 gate/pkg/sy_pkg.sv gate/common/sy_ram_sp.sv gate/fetch/sy_fetch_align.sv gate/fetch/sy_fetch_itcm.sv gate/fetch/sy_fetch_loop_state.sv gate/fetch/sy_fetch_loop.sv gate/fetch/sy_fetch_lookup.sv gate/fetch/sy_loop_buffer.sv gate/fetch/sy_fetch_predecode.sv gate/fetch/sy_fetch_queue.sv gate/fetch/sy_fetch_pa.sv gate/fetch/sy_fetch_follow.sv gate/fetch/sy_fetch.sv --blackboxed-module sy_fetch_pa --blackboxed-module sy_fetch_itcm --blackboxed-module sy_fetch_align --top sy_fetch
prep -top sy_fetch

[strategy simple]
use sat
depth 1
