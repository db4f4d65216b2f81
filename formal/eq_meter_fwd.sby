[tasks]
m19_prove

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
!sed -e 's/^module hm_meter_fwd$/module hm_meter_fwd_mut/' -e "s/ovr_cfg_r <= 1'b0;/ovr_cfg_r <= 1'b1;/" hm_meter_fwd.sv > hm_meter_fwd_mut.sv
!test "$(grep -c "ovr_cfg_r <= 1'b1;" hm_meter_fwd_mut.sv)" = 1
!grep -q '^module hm_meter_fwd_mut$' hm_meter_fwd_mut.sv
read_slang --no-implicit-memories --top hm_meter_fwd -G ADDR_W=1 -G OLDER=7 hm_pkg.sv hm_assert_off.sv hm_meter_fwd.sv
proc
tee -q -o eq_regs.txt select -list t:$dff t:$adff t:$sdff t:$dffe t:$sdffe %co:+[Q] w:* %i
!sed -n 's/^hm_meter_fwd\/\$driver\$\(.*\)$/      assume (gold.\1 == mutant.\1);/p' eq_regs.txt > eq_ties.svh
!sed -n 's/^hm_meter_fwd\/\$driver\$\(.*\)$/    assert (gold.\1 == mutant.\1);/p' eq_regs.txt | grep -v ' (gold.ovr_cfg_r ' > eq_match.svh
!grep -q 'gold.ovr_cfg_r' eq_ties.svh
!test -s eq_match.svh
design -reset
read_slang --no-implicit-memories -D FORMAL --top eq_meter_fwd hm_pkg.sv hm_assert_off.sv hm_meter_fwd.sv hm_meter_fwd_mut.sv eq_meter_fwd.sv
prep -top eq_meter_fwd

[files]
../rtl/hm_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_meter_fwd.sv
eq_meter_fwd.sv
fv_common.svh
