[tasks]
d2_prove
d3_prove
d4_prove
d4_cover

[options]
~d4_cover: mode prove
d4_cover: mode cover
d4_cover: depth 30

[engines]
~d4_cover: abc pdr
d4_cover: smtbmc yices

[script]
d2_prove: read_slang --no-implicit-memories -D FORMAL --top fv_hm_ingress_fifo -G DEPTH=2 hm_assert_off.sv hm_ingress_fifo.sv fv_hm_ingress_fifo.sv
d3_prove: read_slang --no-implicit-memories -D FORMAL --top fv_hm_ingress_fifo -G DEPTH=3 hm_assert_off.sv hm_ingress_fifo.sv fv_hm_ingress_fifo.sv
d4_prove: read_slang --no-implicit-memories -D FORMAL --top fv_hm_ingress_fifo -G DEPTH=4 hm_assert_off.sv hm_ingress_fifo.sv fv_hm_ingress_fifo.sv
d4_cover: read_slang --no-implicit-memories -D FORMAL --top fv_hm_ingress_fifo -G DEPTH=4 hm_assert_off.sv hm_ingress_fifo.sv fv_hm_ingress_fifo.sv
prep -top fv_hm_ingress_fifo

[files]
../rtl/hm_assert_off.sv
../rtl/hm_ingress_fifo.sv
fv_hm_ingress_fifo.sv
fv_common.svh
