-f rtl/hm_psfp.f
formal/fv_hm_envelope_bucket.sv
formal/fv_env_saturation.sv
formal/fv_env_sat_stage.sv
formal/fv_hm_envelope_state.sv
formal/tb_fv_env.sv
