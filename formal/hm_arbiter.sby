[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 34
cover: mode cover
cover: depth 45

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -D FORMAL --top fv_hm_arbiter hm_pkg.sv hm_assert_off.sv hm_arbiter.sv fv_hm_arbiter.sv
prep -top fv_hm_arbiter

[files]
../rtl/hm_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_arbiter.sv
fv_hm_arbiter.sv
fv_common.svh
