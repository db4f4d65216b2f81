[tasks]
fwd_time
fwd_c4
fwd_e1
fwd_c3
fwd_c2
fwd_c1
fwd_e4
fwd_e3
fwd_e2
bucket
sat_stage
sat_stage_products
saturation_cover

[options]
fwd_time: mode bmc
fwd_c4: mode bmc
fwd_e1: mode bmc
fwd_c3: mode bmc
fwd_c2: mode bmc
fwd_c1: mode bmc
fwd_e4: mode bmc
fwd_e3: mode bmc
fwd_e2: mode bmc
fwd_time: depth 22
fwd_c4: depth 27
fwd_e1: depth 34
fwd_c3: depth 28
fwd_c2: depth 29
fwd_c1: depth 30
fwd_e4: depth 31
fwd_e3: depth 32
fwd_e2: depth 33
sat_stage: mode bmc
sat_stage: depth 1
sat_stage_products: mode bmc
sat_stage_products: depth 1
bucket: mode bmc
bucket: depth 1
saturation_cover: mode cover
saturation_cover: depth 1

[engines]
fwd_time: abc bmc3
fwd_c4: abc bmc3
fwd_e1: abc bmc3
fwd_c3: abc bmc3
fwd_c2: abc bmc3
fwd_c1: abc bmc3
fwd_e4: abc bmc3
fwd_e3: abc bmc3
fwd_e2: abc bmc3
sat_stage: smtbmc bitwuzla
sat_stage_products: smtbmc bitwuzla
bucket: smtbmc bitwuzla
saturation_cover: smtbmc yices

[script]
fwd_time: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h100 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_c4: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h001 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_e1: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h080 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_c3: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h002 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_c2: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h004 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_c1: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h008 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_e4: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h010 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_e3: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h020 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_e2: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=18 -G CHECK=9'h040 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd_time: prep -top fv_hm_envelope_state
fwd_c4: prep -top fv_hm_envelope_state
fwd_e1: prep -top fv_hm_envelope_state
fwd_c3: prep -top fv_hm_envelope_state
fwd_c2: prep -top fv_hm_envelope_state
fwd_c1: prep -top fv_hm_envelope_state
fwd_e4: prep -top fv_hm_envelope_state
fwd_e3: prep -top fv_hm_envelope_state
fwd_e2: prep -top fv_hm_envelope_state
sat_stage: read_slang --no-implicit-memories -D FORMAL --top fv_env_sat_stage hm_pkg.sv fv_env_sat_stage.sv
sat_stage_products: read_slang --no-implicit-memories -D FORMAL -G SAT_SUMS=0 --top fv_env_sat_stage hm_pkg.sv fv_env_sat_stage.sv
sat_stage: prep -top fv_env_sat_stage
sat_stage_products: prep -top fv_env_sat_stage
bucket: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_bucket hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_envelope_bucket.sv fv_hm_envelope_bucket.sv
saturation_cover: read_slang --no-implicit-memories -D FORMAL -D FV_COVER -G FREE=1 -G W=110 -G LIMIT_W=57 -G LIMIT_MAX=64'd134217728000000000 -G RATE_MIN=1000 -G D_MAX=64'd2251799813685247 -G PROD_W=100 -G P_LOG2=61 --top fv_env_saturation fv_env_saturation.sv
bucket: prep -top fv_hm_envelope_bucket
saturation_cover: prep -top fv_env_saturation

[files]
../rtl/hm_pkg.sv
../rtl/hm_meter_pkg.sv
../rtl/hm_envelope_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ram_read.sv
../rtl/hm_ram_1p.sv
../rtl/hm_ram_2p.sv
abstract/hm_ecc_enc.sv
abstract/hm_ecc_dec.sv
../rtl/hm_envelope_state.sv
fv_hm_envelope_state.sv
fv_env_sat_stage.sv
../rtl/hm_envelope_bucket.sv
fv_hm_envelope_bucket.sv
fv_env_saturation.sv
