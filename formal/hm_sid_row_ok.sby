[tasks]
m18_prove
m18_cover

[options]
m18_prove: mode prove
m18_prove: depth 8
m18_cover: mode cover
m18_cover: depth 20

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -D FORMAL --top fv_hm_sid_row_ok hm_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p_tile.sv hm_ram_1p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_sid_key.sv hm_sid_hash.sv hm_sid_cam.sv hm_sid_match.sv hm_scrub_hold.sv hm_sid_ways.sv hm_sid_ecc.sv hm_sid_select.sv hm_sid_host.sv hm_sid.sv fv_hm_sid_row_ok.sv
prep -top fv_hm_sid_row_ok

[files]
../rtl/hm_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ram_read.sv
../rtl/hm_ram_1p_tile.sv
../rtl/hm_ram_1p.sv
../rtl/hm_ecc_enc.sv
../rtl/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_init.sv
../rtl/hm_sid_key.sv
../rtl/hm_sid_hash.sv
../rtl/hm_sid_cam.sv
../rtl/hm_sid_match.sv
../rtl/hm_scrub_hold.sv
../rtl/hm_sid_ways.sv
../rtl/hm_sid_ecc.sv
../rtl/hm_sid_select.sv
../rtl/hm_sid_host.sv
../rtl/hm_sid.sv
fv_hm_sid_row_ok.sv
fv_common.svh
