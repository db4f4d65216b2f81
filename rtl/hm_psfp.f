rtl/hm_pkg.sv
rtl/hm_gate_pkg.sv
rtl/hm_meter_pkg.sv
rtl/hm_envelope_pkg.sv
rtl/hm_assert_off.sv
rtl/hm_assert_track.sv
rtl/hm_ram_read.sv
rtl/hm_ram_1p_tile.sv
rtl/hm_ram_1p.sv
rtl/hm_ram_2p_tile.sv
rtl/hm_ram_2p.sv
rtl/hm_ecc_enc.sv
rtl/hm_ecc_dec.sv
rtl/hm_ecc_join.sv
rtl/hm_ecc_log.sv
rtl/hm_sync.sv
rtl/hm_reset.sv
rtl/hm_init.sv
rtl/hm_ingress_fifo.sv
rtl/hm_arbiter.sv
rtl/hm_linearize.sv
rtl/hm_ingress.sv
rtl/hm_sid_key.sv
rtl/hm_sid_hash.sv
rtl/hm_sid_cam.sv
rtl/hm_sid_match.sv
rtl/hm_scrub_hold.sv
rtl/hm_cfg_read.sv
rtl/hm_sid_ways.sv
rtl/hm_sid_ecc.sv
rtl/hm_sid_select.sv
rtl/hm_sid_host.sv
rtl/hm_sid.sv
rtl/hm_filter_scrub.sv
rtl/hm_filter_idx.sv
rtl/hm_filter_cfg.sv
rtl/hm_filter.sv
rtl/hm_gate_div.sv
rtl/hm_gate_sequence.sv
rtl/hm_gate_boundary.sv
rtl/hm_gate_engine.sv
rtl/hm_gate_slot_scrub.sv
rtl/hm_gate_window.sv
rtl/hm_gate_decide.sv
rtl/hm_gate_host.sv
rtl/hm_gate_scrub.sv
rtl/hm_gate.sv
rtl/hm_meter_time.sv
rtl/hm_meter_mul.sv
rtl/hm_meter_bucket.sv
rtl/hm_meter_fwd.sv
rtl/hm_meter_stage.sv
rtl/hm_meter_cfg.sv
rtl/hm_meter_latch.sv
rtl/hm_meter_ecc.sv
rtl/hm_meter_carry.sv
rtl/hm_meter_wb.sv
rtl/hm_meter.sv
rtl/hm_envelope_time.sv
rtl/hm_envelope_mul.sv
rtl/hm_envelope_bucket.sv
rtl/hm_envelope_wave.sv
rtl/hm_envelope_cfg.sv
rtl/hm_envelope_state.sv
rtl/hm_envelope.sv
rtl/hm_sweep.sv
rtl/hm_seqrec_pkg.sv
rtl/hm_seqrec_tick.sv
rtl/hm_seqrec_map.sv
rtl/hm_seqrec_cfg.sv
rtl/hm_seqrec_step.sv
rtl/hm_seqrec_fwd.sv
rtl/hm_seqrec.sv
rtl/hm_ats_pkg.sv
rtl/hm_ats_time.sv
rtl/hm_ats_cfg.sv
rtl/hm_ats_state.sv
rtl/hm_ats_step.sv
rtl/hm_ats_terms.sv
rtl/hm_ats_report.sv
rtl/hm_ats.sv
rtl/hm_action.sv
rtl/hm_stats_rmw.sv
rtl/hm_stats.sv
rtl/hm_axil_slice.sv
rtl/hm_axil_slave.sv
rtl/hm_cmd_ctrl.sv
rtl/hm_csr.sv
rtl/hm_psfp.sv
