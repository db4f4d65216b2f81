[tasks]
fwd
time
step
lemmas_max
lemmas_bound
lemmas_floor
lemmas_res
lemmas_ceil
cover

[options]
fwd: mode bmc
fwd: depth 28
time: mode prove
time: depth 1
step: mode bmc
step: depth 1
lemmas_max: mode bmc
lemmas_max: depth 1
lemmas_bound: mode bmc
lemmas_bound: depth 1
lemmas_floor: mode bmc
lemmas_floor: depth 1
lemmas_res: mode bmc
lemmas_res: depth 1
lemmas_ceil: mode bmc
lemmas_ceil: depth 1
cover: mode cover
cover: depth 27

[engines]
fwd: abc bmc3
time: smtbmc bitwuzla
step: smtbmc yices
lemmas_max: smtbmc yices
lemmas_bound: smtbmc yices
lemmas_floor: smtbmc yices
lemmas_res: smtbmc yices
lemmas_ceil: smtbmc yices
cover: smtbmc yices

[script]
fwd: read_slang --no-implicit-memories -D FORMAL -D FV_CUT_STEP -D FV_NARROW --top fv_hm_ats -G SCHEDS=4 -G GROUPS=2 -G ISSUE_CYCLES=7 hm_pkg.sv hm_ats_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_scrub_hold.sv hm_cfg_read.sv hm_ats_cfg.sv hm_ats_state.sv hm_ats_step.sv hm_ats_terms.sv hm_ats_report.sv hm_ats_time.sv hm_ats.sv fv_hm_ats.sv
time: read_slang --no-implicit-memories -D FORMAL -D FV_TIME_ONLY --top fv_hm_ats -G SCHEDS=4 -G GROUPS=2 hm_pkg.sv hm_ats_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_scrub_hold.sv hm_cfg_read.sv hm_ats_cfg.sv hm_ats_state.sv hm_ats_step.sv hm_ats_terms.sv hm_ats_report.sv hm_ats_time.sv hm_ats.sv fv_hm_ats.sv
cover: read_slang --no-implicit-memories -D FORMAL -D FV_CUT_STEP -D FV_NARROW -D FV_COVER --top fv_hm_ats -G SCHEDS=4 -G GROUPS=2 hm_pkg.sv hm_ats_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_scrub_hold.sv hm_cfg_read.sv hm_ats_cfg.sv hm_ats_state.sv hm_ats_step.sv hm_ats_terms.sv hm_ats_report.sv hm_ats_time.sv hm_ats.sv fv_hm_ats.sv
step: read_slang --no-implicit-memories -D FORMAL --top fv_hm_ats_step hm_pkg.sv hm_ats_pkg.sv hm_ats_step.sv fv_hm_ats_step.sv
lemmas_max: read_slang --no-implicit-memories -D FORMAL -D FV_STEP_LEMMAS -G LEMMAS=16'h8007 --top fv_hm_ats_step hm_pkg.sv hm_ats_pkg.sv hm_ats_step.sv fv_hm_ats_step.sv
lemmas_bound: read_slang --no-implicit-memories -D FORMAL -D FV_STEP_LEMMAS -G LEMMAS=16'h0078 --top fv_hm_ats_step hm_pkg.sv hm_ats_pkg.sv hm_ats_step.sv fv_hm_ats_step.sv
lemmas_floor: read_slang --no-implicit-memories -D FORMAL -D FV_STEP_LEMMAS -G LEMMAS=16'h0B80 --top fv_hm_ats_step hm_pkg.sv hm_ats_pkg.sv hm_ats_step.sv fv_hm_ats_step.sv
lemmas_res: read_slang --no-implicit-memories -D FORMAL -D FV_STEP_LEMMAS -G LEMMAS=16'h0400 --top fv_hm_ats_step hm_pkg.sv hm_ats_pkg.sv hm_ats_step.sv fv_hm_ats_step.sv
lemmas_ceil: read_slang --no-implicit-memories -D FORMAL -D FV_STEP_LEMMAS -G LEMMAS=16'h7000 --top fv_hm_ats_step hm_pkg.sv hm_ats_pkg.sv hm_ats_step.sv fv_hm_ats_step.sv
fwd: select -assert-count 4 w:u_dut.u_step.o_*
fwd: select -assert-count 4 w:u_dut.u_terms.d_lo_r w:u_dut.u_terms.d_hi_r w:u_dut.u_terms.f_lo_r w:u_dut.u_terms.f_hi_r
fwd: cutpoint w:u_dut.u_step.o_* w:u_dut.u_terms.d_lo_r w:u_dut.u_terms.d_hi_r w:u_dut.u_terms.f_lo_r w:u_dut.u_terms.f_hi_r
cover: select -assert-count 4 w:u_dut.u_step.o_*
cover: select -assert-count 4 w:u_dut.u_terms.d_lo_r w:u_dut.u_terms.d_hi_r w:u_dut.u_terms.f_lo_r w:u_dut.u_terms.f_hi_r
cover: cutpoint w:u_dut.u_step.o_* w:u_dut.u_terms.d_lo_r w:u_dut.u_terms.d_hi_r w:u_dut.u_terms.f_lo_r w:u_dut.u_terms.f_hi_r
fwd: prep -top fv_hm_ats
time: prep -top fv_hm_ats
cover: prep -top fv_hm_ats
step: prep -top fv_hm_ats_step
lemmas_max: prep -top fv_hm_ats_step
lemmas_bound: prep -top fv_hm_ats_step
lemmas_floor: prep -top fv_hm_ats_step
lemmas_res: prep -top fv_hm_ats_step
lemmas_ceil: prep -top fv_hm_ats_step

[files]
../rtl/hm_pkg.sv
../rtl/hm_ats_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_assert_track.sv
../rtl/hm_ram_read.sv
../rtl/hm_ram_1p.sv
../rtl/hm_ram_2p.sv
abstract/hm_ecc_enc.sv
abstract/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_scrub_hold.sv
../rtl/hm_cfg_read.sv
../rtl/hm_ats_cfg.sv
../rtl/hm_ats_state.sv
../rtl/hm_ats_step.sv
../rtl/hm_ats_terms.sv
../rtl/hm_ats_report.sv
../rtl/hm_ats_time.sv
../rtl/hm_ats.sv
fv_hm_ats.sv
fv_hm_ats_step.sv
fv_common.svh
