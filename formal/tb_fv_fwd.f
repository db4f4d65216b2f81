rtl/hm_pkg.sv
rtl/hm_gate_pkg.sv
rtl/hm_meter_pkg.sv
rtl/hm_assert_off.sv
rtl/hm_ram_2p_tile.sv
rtl/hm_ram_read.sv
rtl/hm_ram_2p.sv
rtl/hm_ecc_enc.sv
rtl/hm_ecc_dec.sv
rtl/hm_ecc_join.sv
rtl/hm_init.sv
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
rtl/hm_scrub_hold.sv
rtl/hm_gate_slot_scrub.sv
rtl/hm_gate_decide.sv
formal/fv_hm_ecc.sv
formal/fv_hm_meter.sv
formal/fv_hm_gate_octets.sv
formal/tb_fv_fwd.sv
