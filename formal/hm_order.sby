[tasks]
prove
reset
cover

[options]
prove: mode prove
prove: depth 41
reset: mode prove
reset: depth 4
cover: mode cover
cover: depth 67
# Traces come from the witness by simulation, because writing them from the
# solver took longer than reaching the covers
cover: vcd_sim on

[engines]
prove: smtbmc yices
reset: smtbmc yices
cover: smtbmc bitwuzla

[script]
~reset: read_slang --no-implicit-memories -D FORMAL --top fv_hm_order hm_pkg.sv hm_gate_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p_tile.sv hm_ram_1p.sv hm_ram_2p_tile.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_ecc_log.sv hm_sync.sv hm_reset.sv hm_init.sv hm_ingress_fifo.sv hm_arbiter.sv hm_linearize.sv hm_ingress.sv hm_sid_key.sv hm_sid_hash.sv hm_sid_cam.sv hm_sid_match.sv hm_scrub_hold.sv hm_cfg_read.sv hm_sid_ways.sv hm_sid_ecc.sv hm_sid_select.sv hm_sid_host.sv hm_sid.sv hm_filter_scrub.sv hm_filter_idx.sv hm_filter_cfg.sv hm_filter.sv hm_gate_div.sv hm_gate_sequence.sv hm_gate_boundary.sv hm_gate_engine.sv hm_gate_slot_scrub.sv hm_gate_window.sv hm_gate_decide.sv hm_gate_host.sv hm_gate_scrub.sv hm_gate.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv hm_envelope_time.sv hm_envelope_mul.sv hm_envelope_bucket.sv hm_envelope_wave.sv hm_envelope_cfg.sv hm_envelope_state.sv hm_envelope.sv hm_sweep.sv hm_seqrec_pkg.sv hm_seqrec_tick.sv hm_seqrec_map.sv hm_seqrec_cfg.sv hm_seqrec_step.sv hm_seqrec_fwd.sv hm_seqrec.sv hm_ats_pkg.sv hm_ats_time.sv hm_ats_cfg.sv hm_ats_state.sv hm_ats_step.sv hm_ats_terms.sv hm_ats_report.sv hm_ats.sv hm_action.sv hm_stats_rmw.sv hm_stats.sv hm_axil_slice.sv hm_axil_slave.sv hm_cmd_ctrl.sv hm_csr.sv hm_psfp.sv fv_hm_order.sv
reset: read_slang --no-implicit-memories -D FORMAL -D FV_RESET --top fv_hm_order hm_pkg.sv hm_gate_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_assert_track.sv hm_ram_read.sv hm_ram_1p_tile.sv hm_ram_1p.sv hm_ram_2p_tile.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_ecc_log.sv hm_sync.sv hm_reset.sv hm_init.sv hm_ingress_fifo.sv hm_arbiter.sv hm_linearize.sv hm_ingress.sv hm_sid_key.sv hm_sid_hash.sv hm_sid_cam.sv hm_sid_match.sv hm_scrub_hold.sv hm_cfg_read.sv hm_sid_ways.sv hm_sid_ecc.sv hm_sid_select.sv hm_sid_host.sv hm_sid.sv hm_filter_scrub.sv hm_filter_idx.sv hm_filter_cfg.sv hm_filter.sv hm_gate_div.sv hm_gate_sequence.sv hm_gate_boundary.sv hm_gate_engine.sv hm_gate_slot_scrub.sv hm_gate_window.sv hm_gate_decide.sv hm_gate_host.sv hm_gate_scrub.sv hm_gate.sv hm_meter_time.sv hm_meter_mul.sv hm_meter_bucket.sv hm_meter_fwd.sv hm_meter_stage.sv hm_meter_cfg.sv hm_meter_latch.sv hm_meter_ecc.sv hm_meter_carry.sv hm_meter_wb.sv hm_meter.sv hm_envelope_time.sv hm_envelope_mul.sv hm_envelope_bucket.sv hm_envelope_wave.sv hm_envelope_cfg.sv hm_envelope_state.sv hm_envelope.sv hm_sweep.sv hm_seqrec_pkg.sv hm_seqrec_tick.sv hm_seqrec_map.sv hm_seqrec_cfg.sv hm_seqrec_step.sv hm_seqrec_fwd.sv hm_seqrec.sv hm_ats_pkg.sv hm_ats_time.sv hm_ats_cfg.sv hm_ats_state.sv hm_ats_step.sv hm_ats_terms.sv hm_ats_report.sv hm_ats.sv hm_action.sv hm_stats_rmw.sv hm_stats.sv hm_axil_slice.sv hm_axil_slave.sv hm_cmd_ctrl.sv hm_csr.sv hm_psfp.sv fv_hm_order.sv
hierarchy -top fv_hm_order
proc
# Unit results, requests and times leave the op chain free
cutpoint -noscopeinfo w:u_dut.sid_sid w:u_dut.sid_flt w:u_dut.sid_mtr w:u_dut.flt_flt w:u_dut.flt_mtr
cutpoint -noscopeinfo w:u_dut.gate_res w:u_dut.gate_mtr w:u_dut.mtr_mtr w:u_dut.seq_res w:u_dut.cmd
cutpoint -noscopeinfo w:u_dut.ats_res
cutpoint -noscopeinfo w:u_dut.env_enable w:u_dut.env_member w:u_dut.env_mtr w:u_dut.env_mtr_valid
cutpoint -noscopeinfo w:u_dut.env_latch_set w:u_dut.env_latch_meter
cutpoint -noscopeinfo w:u_dut.port_cfg
cutpoint -noscopeinfo w:u_dut.host_req w:u_dut.sweep_req w:u_dut.sweep_index w:u_dut.scrub_req w:u_dut.scrub_index
cutpoint -noscopeinfo w:u_dut.u_ingress.op_time w:u_dut.u_ingress.local_time
prep -top fv_hm_order

[files]
../rtl/hm_pkg.sv
../rtl/hm_gate_pkg.sv
../rtl/hm_meter_pkg.sv
../rtl/hm_envelope_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_assert_track.sv
../rtl/hm_ram_read.sv
../rtl/hm_ram_1p_tile.sv
../rtl/hm_ram_1p.sv
../rtl/hm_ram_2p_tile.sv
../rtl/hm_ram_2p.sv
../rtl/hm_ecc_enc.sv
../rtl/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_ecc_log.sv
../rtl/hm_sync.sv
../rtl/hm_reset.sv
../rtl/hm_init.sv
../rtl/hm_ingress_fifo.sv
../rtl/hm_arbiter.sv
../rtl/hm_linearize.sv
../rtl/hm_ingress.sv
../rtl/hm_sid_key.sv
../rtl/hm_sid_hash.sv
../rtl/hm_sid_cam.sv
../rtl/hm_sid_match.sv
../rtl/hm_scrub_hold.sv
../rtl/hm_cfg_read.sv
../rtl/hm_sid_ways.sv
../rtl/hm_sid_ecc.sv
../rtl/hm_sid_select.sv
../rtl/hm_sid_host.sv
../rtl/hm_sid.sv
../rtl/hm_filter_scrub.sv
../rtl/hm_filter_idx.sv
../rtl/hm_filter_cfg.sv
../rtl/hm_filter.sv
../rtl/hm_gate_div.sv
../rtl/hm_gate_sequence.sv
../rtl/hm_gate_boundary.sv
../rtl/hm_gate_engine.sv
../rtl/hm_gate_slot_scrub.sv
../rtl/hm_gate_window.sv
../rtl/hm_gate_decide.sv
../rtl/hm_gate_host.sv
../rtl/hm_gate_scrub.sv
../rtl/hm_gate.sv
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
../rtl/hm_envelope_time.sv
../rtl/hm_envelope_mul.sv
../rtl/hm_envelope_bucket.sv
../rtl/hm_envelope_wave.sv
../rtl/hm_envelope_cfg.sv
../rtl/hm_envelope_state.sv
../rtl/hm_envelope.sv
../rtl/hm_sweep.sv
../rtl/hm_seqrec_pkg.sv
../rtl/hm_seqrec_tick.sv
../rtl/hm_seqrec_map.sv
../rtl/hm_seqrec_cfg.sv
../rtl/hm_seqrec_step.sv
../rtl/hm_seqrec_fwd.sv
../rtl/hm_seqrec.sv
../rtl/hm_ats_pkg.sv
../rtl/hm_ats_time.sv
../rtl/hm_ats_cfg.sv
../rtl/hm_ats_state.sv
../rtl/hm_ats_step.sv
../rtl/hm_ats_terms.sv
../rtl/hm_ats_report.sv
../rtl/hm_ats.sv
../rtl/hm_action.sv
../rtl/hm_stats_rmw.sv
../rtl/hm_stats.sv
../rtl/hm_axil_slice.sv
../rtl/hm_axil_slave.sv
../rtl/hm_cmd_ctrl.sv
../rtl/hm_csr.sv
../rtl/hm_psfp.sv
fv_hm_order.sv
fv_common.svh
