rtl/hm_pkg.sv
rtl/hm_ram_2p_tile.sv
rtl/hm_ram_2p.sv
rtl/hm_ecc_enc.sv
rtl/hm_ecc_dec.sv
rtl/hm_ecc_join.sv
rtl/hm_init.sv
rtl/hm_ingress_fifo.sv
rtl/hm_arbiter.sv
rtl/hm_linearize.sv
rtl/hm_ingress.sv
rtl/hm_stats_rmw.sv
rtl/hm_stats.sv
formal/fv_hm_arbiter.sv
formal/fv_hm_ingress_fifo.sv
formal/fv_hm_ingress.sv
formal/fv_hm_stats.sv
formal/tb_fv.sv
