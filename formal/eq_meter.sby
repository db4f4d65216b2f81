[tasks]
m19_env m19 env
m19_bmc m19 bmc
m20_bmc m20 bmc
m24_bmc m24 bmc
m19_pdr m19 pdr
m20_pdr m20 pdr
m24_pdr m24 pdr
m03_bmc m03 bmc
m03_zero m03 zero
m19_zero m19 zero
m20_zero m20 zero
m24_zero m24 zero

[options]
bmc: mode bmc
bmc: depth 24
zero: mode bmc
zero: depth 40
pdr: mode prove
env: mode prove
env: depth 2

[engines]
bmc: abc bmc3
zero: abc bmc3
pdr: abc pdr
env: smtbmc yices

[script]
m19: !sed -e 's/^module hm_meter_fwd$/module hm_meter_fwd_mut/' -e "80s/ovr_cfg_r <= 1'b0;/ovr_cfg_r <= 1'b1;/" hm_meter_fwd.sv > hm_meter_fwd_mut.sv
m19: !grep -q "ovr_cfg_r <= 1'b1;" hm_meter_fwd_mut.sv
m19: !sed -e 's/^module hm_meter$/module hm_meter_mut/' -e 's/^  hm_meter_fwd #(/  hm_meter_fwd_mut #(/' hm_meter.sv > hm_meter_mut.sv
m20: !sed -e 's/^module hm_meter_bucket$/module hm_meter_bucket_mut/' -e "160s/commit_r <= 1'b0;/commit_r <= 1'b1;/" hm_meter_bucket.sv > hm_meter_bucket_mut.sv
m20: !grep -q "commit_r <= 1'b1;" hm_meter_bucket_mut.sv
m20: !sed -e 's/^module hm_meter$/module hm_meter_mut/' -e 's/^  hm_meter_bucket #(/  hm_meter_bucket_mut #(/' hm_meter.sv > hm_meter_mut.sv
m24: !sed -e 's/^module hm_meter_ecc$/module hm_meter_ecc_mut/' -e "201s/hold_r\[s\]   <= 1'b0;/hold_r[s]   <= 1'b1;/" hm_meter_ecc.sv > hm_meter_ecc_mut.sv
m24: !grep -q "hold_r\[s\]   <= 1'b1;" hm_meter_ecc_mut.sv
m03: !sed -e 's/^module hm_meter_ecc$/module hm_meter_ecc_mut/' -e '126s/(inj_r\[S_MUL\] && (^inject_r))/(inj_r[S_MUL] || (^inject_r))/' hm_meter_ecc.sv > hm_meter_ecc_mut.sv
m03: !grep -q 'inj_r\[S_MUL\] || (^inject_r)' hm_meter_ecc_mut.sv
m03: !sed -e 's/^module hm_meter$/module hm_meter_mut/' -e 's/^  hm_meter_ecc #(/  hm_meter_ecc_mut #(/' hm_meter.sv > hm_meter_mut.sv
m24: !sed -e 's/^module hm_meter$/module hm_meter_mut/' -e 's/^  hm_meter_ecc #(/  hm_meter_ecc_mut #(/' hm_meter.sv > hm_meter_mut.sv
!grep -q '^module hm_meter_mut$' hm_meter_mut.sv
!touch hm_meter_fwd_mut.sv hm_meter_bucket_mut.sv hm_meter_ecc_mut.sv
read_slang --no-implicit-memories --top hm_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv
proc
tee -q -o eq_regs.txt select -list t:$dff t:$adff t:$sdff t:$dffe t:$sdffe %co:+[Q] w:* %i
!sed -n 's/^hm_meter\/\$driver\$\(.*\)$/      assume (gold.\1 == mutant.\1);/p' eq_regs.txt > eq_ties.svh
!test -s eq_ties.svh
design -reset
~env: read_slang --no-implicit-memories -D FORMAL --top eq_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv hm_meter_bucket_mut.sv hm_meter_fwd_mut.sv hm_meter_ecc_mut.sv hm_meter_mut.sv eq_meter.sv
env: read_slang --no-implicit-memories -D FORMAL -D EQ_ENV --top eq_meter -G METERS=2 hm_pkg.sv hm_meter_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv hm_meter_bucket_mut.sv hm_meter_fwd_mut.sv hm_meter_ecc_mut.sv hm_meter_mut.sv eq_meter.sv
prep -top eq_meter
zero: setundef -zero -init

[files]
../rtl/hm_pkg.sv
../rtl/hm_meter_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ram_2p.sv
../rtl/hm_ecc_enc.sv
../rtl/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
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
eq_meter.sv
fv_common.svh
