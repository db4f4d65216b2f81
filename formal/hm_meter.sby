[tasks]
bmc
prove
full
cover

[options]
timeout 600
bmc: mode bmc
bmc: depth 37
prove: mode prove
full: mode bmc
full: depth 18
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
full: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang --no-implicit-memories -D FORMAL -D FV_SAMPLED --top fv_hm_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv fv_hm_meter.sv
full: read_slang --no-implicit-memories -D FORMAL --top fv_hm_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv fv_hm_meter.sv
prove: read_slang --no-implicit-memories -D FORMAL -D FV_NO_DATA --top fv_hm_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv fv_hm_meter.sv
cover: read_slang --no-implicit-memories -D FORMAL --top fv_hm_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv fv_hm_meter.sv
select -assert-count 13 w:u_dut.u_mul.o_* w:u_dut.u_stage.cmt_*_nb_r w:u_dut.u_bucket.?_fin w:u_dut.u_bucket.?_ge_t w:u_dut.u_time.*_nxt
cutpoint w:u_dut.u_mul.o_* w:u_dut.u_stage.cmt_*_nb_r w:u_dut.u_bucket.?_fin w:u_dut.u_bucket.?_ge_t w:u_dut.u_time.*_nxt
select -assert-count 5 w:*.upset
cutpoint w:*.upset
prep -top fv_hm_meter
select -assert-none t:$mul

[files]
../rtl/hm_pkg.sv
../rtl/hm_meter_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ram_2p.sv
abstract/hm_ecc_enc.sv
abstract/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_init.sv
../rtl/hm_meter_time.sv
../rtl/hm_meter_mul.sv
../rtl/hm_meter_bucket.sv
../rtl/hm_meter_fwd.sv
../rtl/hm_meter_stage.sv
../rtl/hm_meter_cfg.sv
../rtl/hm_meter_latch.sv
../rtl/hm_meter_ecc.sv
../rtl/hm_meter_carry.sv
../rtl/hm_meter_wb.sv
../rtl/hm_meter.sv
fv_hm_meter.sv
fv_common.svh
