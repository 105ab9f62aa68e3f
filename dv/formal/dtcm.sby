[tasks]
banks4_full
banks4_any
banks2_full
banks2_any
cover_banks4

[options]
~cover_banks4: mode prove
~cover_banks4: depth 16
cover_banks4: mode cover
cover_banks4: depth 12

[engines]
smtbmc bitwuzla

[script]
banks4_full: read_slang --no-synthesis-define -D FORMAL --single-unit -G DTCM_BANKS=4 -G DTCM_BANK_W=64 -G FULL_LOAD=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_tcm_bank.sv sy_dtcm.sv tb_vbank_checks.sv dtcm_env.sv --top sy_dtcm_env
banks4_any: read_slang --no-synthesis-define -D FORMAL --single-unit -G DTCM_BANKS=4 -G DTCM_BANK_W=64 -G FULL_LOAD=0 macros.svh sy_pkg.sv sy_ram_sp.sv sy_tcm_bank.sv sy_dtcm.sv tb_vbank_checks.sv dtcm_env.sv --top sy_dtcm_env
banks2_full: read_slang --no-synthesis-define -D FORMAL --single-unit -G DTCM_BANKS=2 -G DTCM_BANK_W=128 -G FULL_LOAD=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_tcm_bank.sv sy_dtcm.sv tb_vbank_checks.sv dtcm_env.sv --top sy_dtcm_env
banks2_any: read_slang --no-synthesis-define -D FORMAL --single-unit -G DTCM_BANKS=2 -G DTCM_BANK_W=128 -G FULL_LOAD=0 macros.svh sy_pkg.sv sy_ram_sp.sv sy_tcm_bank.sv sy_dtcm.sv tb_vbank_checks.sv dtcm_env.sv --top sy_dtcm_env
cover_banks4: read_slang --no-synthesis-define -D FORMAL --single-unit -G DTCM_BANKS=4 -G DTCM_BANK_W=64 -G FULL_LOAD=1 macros.svh sy_pkg.sv sy_ram_sp.sv sy_tcm_bank.sv sy_dtcm.sv tb_vbank_checks.sv dtcm_env.sv --top sy_dtcm_env
prep -top sy_dtcm_env

[files]
macros.svh
dtcm_env.sv
../tb/tb_vbank_checks.sv
../../rtl/pkg/sy_assert.svh
../../rtl/pkg/sy_pkg.sv
../../rtl/common/sy_ram_sp.sv
../../rtl/mem/sy_tcm_bank.sv
../../rtl/mem/sy_dtcm.sv
