-f rtl/hm_psfp.f
formal/fv_hm_ats.sv
formal/fv_hm_ats_step.sv
formal/tb_fv_ats.sv
