[tasks]
prove
fwd
step
bmc
cover

[options]
prove: mode prove
prove: depth 1
fwd: mode bmc
fwd: depth 40
step: mode prove
step: depth 1
bmc: mode bmc
bmc: depth 38
cover: mode cover
cover: depth 42

[engines]
prove: smtbmc bitwuzla
fwd: smtbmc bitwuzla
step: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --no-implicit-memories -D FORMAL -D FV_TICK_ONLY --top fv_hm_seqrec -G HANDLES=4 -G FUNCS=2 hm_pkg.sv seqrec_ref_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_ecc_log.sv hm_scrub_hold.sv hm_cfg_read.sv hm_init.sv hm_seqrec_pkg.sv hm_seqrec_tick.sv hm_seqrec_map.sv hm_seqrec_cfg.sv hm_seqrec_step.sv hm_seqrec_fwd.sv hm_seqrec.sv fv_hm_seqrec.sv
fwd: read_slang --no-implicit-memories -D FORMAL -D FV_NO_TICK -D FV_CUT_STEP --top fv_hm_seqrec -G HANDLES=4 -G FUNCS=2 hm_pkg.sv seqrec_ref_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_ecc_log.sv hm_scrub_hold.sv hm_cfg_read.sv hm_init.sv hm_seqrec_pkg.sv hm_seqrec_tick.sv hm_seqrec_map.sv hm_seqrec_cfg.sv hm_seqrec_step.sv hm_seqrec_fwd.sv hm_seqrec.sv fv_hm_seqrec.sv
step: read_slang --no-implicit-memories -D FORMAL --top fv_hm_seqrec_step hm_pkg.sv seqrec_ref_pkg.sv hm_seqrec_pkg.sv hm_assert_off.sv hm_seqrec_step.sv fv_hm_seqrec_step.sv
bmc: read_slang --no-implicit-memories -D FORMAL -D FV_FREE_TICK --top fv_hm_seqrec -G HANDLES=4 -G FUNCS=2 hm_pkg.sv seqrec_ref_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_ecc_log.sv hm_scrub_hold.sv hm_cfg_read.sv hm_init.sv hm_seqrec_pkg.sv hm_seqrec_tick.sv hm_seqrec_map.sv hm_seqrec_cfg.sv hm_seqrec_step.sv hm_seqrec_fwd.sv hm_seqrec.sv fv_hm_seqrec.sv
cover: read_slang --no-implicit-memories -D FORMAL -D FV_FREE_TICK -D FV_COVER --top fv_hm_seqrec -G HANDLES=4 -G FUNCS=2 hm_pkg.sv seqrec_ref_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_ecc_log.sv hm_scrub_hold.sv hm_cfg_read.sv hm_init.sv hm_seqrec_pkg.sv hm_seqrec_tick.sv hm_seqrec_map.sv hm_seqrec_cfg.sv hm_seqrec_step.sv hm_seqrec_fwd.sv hm_seqrec.sv fv_hm_seqrec.sv
fwd: select -assert-count 7 w:u_dut.u_step.o_*
fwd: cutpoint w:u_dut.u_step.o_*
bmc: select -assert-count 2 w:u_dut.u_tick.o_tick w:u_dut.u_tick.o_tick_late
bmc: cutpoint w:u_dut.u_tick.o_tick w:u_dut.u_tick.o_tick_late
cover: select -assert-count 2 w:u_dut.u_tick.o_tick w:u_dut.u_tick.o_tick_late
cover: cutpoint w:u_dut.u_tick.o_tick w:u_dut.u_tick.o_tick_late
prove: prep -top fv_hm_seqrec
fwd: prep -top fv_hm_seqrec
bmc: prep -top fv_hm_seqrec
cover: prep -top fv_hm_seqrec
step: prep -top fv_hm_seqrec_step

[files]
../rtl/hm_pkg.sv
../dv/unit/seqrec_ref_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_assert_track.sv
../rtl/hm_ram_read.sv
../rtl/hm_ram_1p.sv
../rtl/hm_ram_2p.sv
abstract/hm_ecc_enc.sv
abstract/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_ecc_log.sv
../rtl/hm_scrub_hold.sv
../rtl/hm_cfg_read.sv
../rtl/hm_init.sv
../rtl/hm_seqrec_pkg.sv
../rtl/hm_seqrec_tick.sv
../rtl/hm_seqrec_map.sv
../rtl/hm_seqrec_cfg.sv
../rtl/hm_seqrec_step.sv
../rtl/hm_seqrec_fwd.sv
../rtl/hm_seqrec.sv
fv_hm_seqrec.sv
fv_hm_seqrec_step.sv
fv_common.svh
