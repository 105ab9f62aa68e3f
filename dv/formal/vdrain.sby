[tasks]
vissue
vlsu unit_vlsu
vlsu_cover unit_vlsu
drain unit_drain
drain_cover unit_drain

[options]
vissue: mode prove
vissue: depth 2
vlsu: mode bmc
vlsu: depth 22
vlsu_cover: mode cover
vlsu_cover: depth 22
drain: mode bmc
drain: depth 24
drain_cover: mode cover
drain_cover: depth 24
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
vissue: read_slang --no-synthesis-define -D FORMAL --single-unit -G VLEN=64 macros_quiet.svh -F rtl/sy_dsp.f tb_vdrain_checks.sv vissue_env.sv --top sy_vissue_env
vissue: prep -top sy_vissue_env
unit_vlsu: read_slang --no-synthesis-define -D FORMAL --single-unit macros_quiet.svh -F rtl/sy_dsp.f tb_vdrain_checks.sv vlsu_env.sv --top sy_vlsu_env
unit_vlsu: prep -top sy_vlsu_env
unit_drain: read_slang --no-synthesis-define -D FORMAL --single-unit macros_quiet.svh -F rtl/sy_dsp.f tb_vdrain_checks.sv vdrain_env.sv --top sy_vdrain_env
unit_drain: prep -top sy_vdrain_env

[files]
macros_quiet.svh
vissue_env.sv
vlsu_env.sv
vdrain_env.sv
../tb/tb_vdrain_checks.sv
rtl ../../rtl
