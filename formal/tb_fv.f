-f rtl/hm_psfp.f
formal/fv_hm_arbiter.sv
formal/fv_hm_ingress_fifo.sv
formal/fv_hm_ingress.sv
formal/fv_hm_stats_pipe.sv
formal/fv_hm_stats.sv
formal/fv_hm_order.sv
formal/fv_hm_sid_row_ok.sv
formal/tb_fv.sv
