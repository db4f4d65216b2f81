[tasks]
d2_prove
d4_prove
cover
reset_ready

[options]
d2_prove: mode prove
d4_prove: mode prove
d2_prove: depth 4
d4_prove: depth 4
cover: mode cover
cover: depth 45
reset_ready: mode bmc
reset_ready: depth 12

[engines]
smtbmc yices

[script]
d2_prove: read_slang --no-implicit-memories --allow-hierarchical-const -D FORMAL --top fv_hm_ingress hm_pkg.sv hm_assert_off.sv hm_ingress_fifo.sv hm_arbiter.sv hm_linearize.sv hm_ingress.sv hm_init.sv fv_hm_ingress.sv
d4_prove: read_slang --no-implicit-memories --allow-hierarchical-const -D FORMAL --top fv_hm_ingress -G FIFO_DEPTH=4 hm_pkg.sv hm_assert_off.sv hm_ingress_fifo.sv hm_arbiter.sv hm_linearize.sv hm_ingress.sv hm_init.sv fv_hm_ingress.sv
cover: read_slang --no-implicit-memories --allow-hierarchical-const -D FORMAL --top fv_hm_ingress hm_pkg.sv hm_assert_off.sv hm_ingress_fifo.sv hm_arbiter.sv hm_linearize.sv hm_ingress.sv hm_init.sv fv_hm_ingress.sv
reset_ready: read_slang --no-implicit-memories --allow-hierarchical-const -D FORMAL -D FV_RESET_READY --top fv_hm_ingress hm_pkg.sv hm_assert_off.sv hm_ingress_fifo.sv hm_arbiter.sv hm_linearize.sv hm_ingress.sv hm_init.sv fv_hm_ingress.sv
prep -top fv_hm_ingress

[files]
../rtl/hm_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ingress_fifo.sv
../rtl/hm_arbiter.sv
../rtl/hm_linearize.sv
../rtl/hm_ingress.sv
../rtl/hm_init.sv
fv_hm_ingress.sv
fv_common.svh
