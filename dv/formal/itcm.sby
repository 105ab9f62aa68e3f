[tasks]
issue4_fetch prove
issue4_dma prove
issue4_any prove
issue8_fetch prove
issue8_dma prove
issue8_any prove
cover_issue4_fetch cover
cover_issue4_dma cover
cover_issue8_fetch cover
cover_issue8_dma cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 10
timeout 120

[engines]
smtbmc bitwuzla

[script]
issue4_fetch: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=4 -G ITCM_BYTES=128 -G FULL_FETCH=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
issue4_dma: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=4 -G ITCM_BYTES=128 -G FULL_DMA=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
issue4_any: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=4 -G ITCM_BYTES=128 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
issue8_fetch: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=8 -G ITCM_BYTES=256 -G FULL_FETCH=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
issue8_dma: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=8 -G ITCM_BYTES=256 -G FULL_DMA=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
issue8_any: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=8 -G ITCM_BYTES=256 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
cover_issue4_fetch: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=4 -G ITCM_BYTES=128 -G FULL_FETCH=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
cover_issue4_dma: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=4 -G ITCM_BYTES=128 -G FULL_DMA=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
cover_issue8_fetch: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=8 -G ITCM_BYTES=256 -G FULL_FETCH=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
cover_issue8_dma: read_slang --no-synthesis-define -D FORMAL --single-unit -G ISSUE_W=8 -G ITCM_BYTES=256 -G FULL_DMA=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_fetch_itcm.sv tb_itcm_checks.sv itcm_env.sv --top sy_itcm_env
prep -top sy_itcm_env

[files]
macros.svh
itcm_env.sv
../tb/tb_itcm_checks.sv
../../rtl/pkg/sy_assert.svh
../../rtl/pkg/sy_pkg.sv
../../rtl/common/sy_ram_sp.sv
../../rtl/fetch/sy_fetch_itcm.sv
