[tasks]
depth3
depth4
depth8

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
depth3: read_slang --no-synthesis-define -D FORMAL --single-unit -G VQ_DEPTH=3 macros.svh sy_pkg.sv sy_vq.sv vq_env.sv --top sy_vq_env
depth4: read_slang --no-synthesis-define -D FORMAL --single-unit -G VQ_DEPTH=4 macros.svh sy_pkg.sv sy_vq.sv vq_env.sv --top sy_vq_env
depth8: read_slang --no-synthesis-define -D FORMAL --single-unit -G VQ_DEPTH=8 macros.svh sy_pkg.sv sy_vq.sv vq_env.sv --top sy_vq_env
prep -top sy_vq_env

[files]
macros.svh
vq_env.sv
../../rtl/pkg/sy_assert.svh
../../rtl/pkg/sy_pkg.sv
../../rtl/vector/sy_vq.sv
