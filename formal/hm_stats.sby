[tasks]
rows2_prove
rows4_prove
rows2_bmc
rows4_bmc
rows2_cover
rows4_cover

[options]
rows2_prove: mode prove
rows4_prove: mode prove
rows2_prove: depth 1
rows4_prove: depth 1
rows2_bmc: mode bmc
rows4_bmc: mode bmc
rows2_bmc: depth 13
rows4_bmc: depth 13
rows2_cover: mode cover
rows4_cover: mode cover
rows2_cover: depth 20
rows4_cover: depth 20

[engines]
rows2_prove: smtbmc bitwuzla
rows4_prove: smtbmc bitwuzla
rows2_cover: smtbmc yices
rows4_cover: smtbmc yices
rows2_bmc: smtbmc bitwuzla
rows4_bmc: smtbmc yices

[script]
rows2_prove: read_slang --no-implicit-memories -D FORMAL -D FV_CUT_DECODER --top fv_hm_stats -G ROWS=2 hm_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_stats_rmw.sv hm_stats.sv fv_hm_stats_pipe.sv fv_hm_stats.sv
rows2_cover: read_slang --no-implicit-memories -D FORMAL --top fv_hm_stats -G ROWS=2 hm_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_stats_rmw.sv hm_stats.sv fv_hm_stats_pipe.sv fv_hm_stats.sv
rows2_bmc: read_slang --no-implicit-memories -D FORMAL -D FV_NO_LEMMAS --top fv_hm_stats -G ROWS=2 hm_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_stats_rmw.sv hm_stats.sv fv_hm_stats_pipe.sv fv_hm_stats.sv
rows4_prove: read_slang --no-implicit-memories -D FORMAL -D FV_CUT_DECODER --top fv_hm_stats -G ROWS=4 hm_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_stats_rmw.sv hm_stats.sv fv_hm_stats_pipe.sv fv_hm_stats.sv
rows4_cover: read_slang --no-implicit-memories -D FORMAL --top fv_hm_stats -G ROWS=4 hm_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_stats_rmw.sv hm_stats.sv fv_hm_stats_pipe.sv fv_hm_stats.sv
rows4_bmc: read_slang --no-implicit-memories -D FORMAL -D FV_NO_LEMMAS --top fv_hm_stats -G ROWS=4 hm_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_stats_rmw.sv hm_stats.sv fv_hm_stats_pipe.sv fv_hm_stats.sv
prep -top fv_hm_stats
flatten
rows2_prove: cutpoint -noscopeinfo w:u_dut.u_filter_cnt.dec_data w:u_dut.u_filter_cnt.dec_corr w:u_dut.u_filter_cnt.dec_uncorr
rows2_prove: cutpoint -noscopeinfo w:u_dut.u_meter_cnt.dec_data w:u_dut.u_meter_cnt.dec_corr w:u_dut.u_meter_cnt.dec_uncorr
rows2_prove: cutpoint -noscopeinfo w:u_dut.u_seq_cnt.dec_data w:u_dut.u_seq_cnt.dec_corr w:u_dut.u_seq_cnt.dec_uncorr
rows2_prove: cutpoint -noscopeinfo w:u_dut.u_ats_cnt.dec_data w:u_dut.u_ats_cnt.dec_corr w:u_dut.u_ats_cnt.dec_uncorr
rows4_prove: cutpoint -noscopeinfo w:u_dut.u_filter_cnt.dec_data w:u_dut.u_filter_cnt.dec_corr w:u_dut.u_filter_cnt.dec_uncorr
rows4_prove: cutpoint -noscopeinfo w:u_dut.u_meter_cnt.dec_data w:u_dut.u_meter_cnt.dec_corr w:u_dut.u_meter_cnt.dec_uncorr
rows4_prove: cutpoint -noscopeinfo w:u_dut.u_seq_cnt.dec_data w:u_dut.u_seq_cnt.dec_corr w:u_dut.u_seq_cnt.dec_uncorr
rows4_prove: cutpoint -noscopeinfo w:u_dut.u_ats_cnt.dec_data w:u_dut.u_ats_cnt.dec_corr w:u_dut.u_ats_cnt.dec_uncorr
opt_clean

[files]
../rtl/hm_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ram_2p.sv
../rtl/hm_ecc_enc.sv
../rtl/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_init.sv
../rtl/hm_stats_rmw.sv
../rtl/hm_stats.sv
fv_hm_stats_pipe.sv
fv_hm_stats.sv
fv_common.svh
