[tasks]
fwd
bucket
sat_stage
sat_stage_products
saturation
saturation_products
saturation_reduced
saturation_cover

[options]
fwd: mode bmc
fwd: depth 39
sat_stage: mode bmc
sat_stage: depth 1
sat_stage_products: mode bmc
sat_stage_products: depth 1
bucket: mode bmc
bucket: depth 1
saturation: mode bmc
saturation: depth 1
saturation_products: mode bmc
saturation_products: depth 1
saturation_reduced: mode bmc
saturation_reduced: depth 1
saturation_cover: mode cover
saturation_cover: depth 1

[engines]
fwd: smtbmc yices
sat_stage: smtbmc bitwuzla
sat_stage_products: smtbmc bitwuzla
bucket: smtbmc bitwuzla
saturation: smtbmc bitwuzla
saturation_products: smtbmc bitwuzla
saturation_reduced: smtbmc bitwuzla
saturation_cover: smtbmc yices

[script]
fwd: read_slang --no-implicit-memories -D FORMAL -D FV_NARROW --top fv_hm_envelope_state -G ENVELOPES=2 -G ISSUE_CYCLES=20 hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_assert_off.sv hm_ram_read.sv hm_ram_1p.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_envelope_state.sv fv_hm_envelope_state.sv
fwd: prep -top fv_hm_envelope_state
sat_stage: read_slang --no-implicit-memories -D FORMAL --top fv_env_sat_stage hm_pkg.sv fv_env_sat_stage.sv
sat_stage_products: read_slang --no-implicit-memories -D FORMAL -G SAT_SUMS=0 --top fv_env_sat_stage hm_pkg.sv fv_env_sat_stage.sv
sat_stage: prep -top fv_env_sat_stage
sat_stage_products: prep -top fv_env_sat_stage
bucket: read_slang --no-implicit-memories -D FORMAL --top fv_hm_envelope_bucket hm_pkg.sv hm_meter_pkg.sv hm_envelope_pkg.sv hm_envelope_bucket.sv fv_hm_envelope_bucket.sv
saturation: read_slang --no-implicit-memories -D FORMAL -G FREE=1 -G W=110 -G LIMIT_W=57 -G LIMIT_MAX=64'd134217728000000000 -G RATE_MIN=1000 -G D_MAX=64'd2251799813685247 -G PROD_W=100 -G P_LOG2=61 --top fv_env_saturation fv_env_saturation.sv
saturation_products: read_slang --no-implicit-memories -D FORMAL -G FREE=1 -G W=110 -G LIMIT_W=57 -G LIMIT_MAX=64'd134217728000000000 -G RATE_MIN=1000 -G D_MAX=64'd2251799813685247 -G PROD_W=100 -G P_LOG2=61 -G SAT_SUMS=0 --top fv_env_saturation fv_env_saturation.sv
saturation_reduced: read_slang --no-implicit-memories -D FORMAL --top fv_env_saturation fv_env_saturation.sv
saturation_cover: read_slang --no-implicit-memories -D FORMAL -D FV_COVER -G FREE=1 -G W=110 -G LIMIT_W=57 -G LIMIT_MAX=64'd134217728000000000 -G RATE_MIN=1000 -G D_MAX=64'd2251799813685247 -G PROD_W=100 -G P_LOG2=61 --top fv_env_saturation fv_env_saturation.sv
bucket: prep -top fv_hm_envelope_bucket
saturation: prep -top fv_env_saturation
saturation_products: prep -top fv_env_saturation
saturation_reduced: prep -top fv_env_saturation
saturation_cover: prep -top fv_env_saturation

[files]
fwd: ../rtl/hm_pkg.sv
fwd: ../rtl/hm_meter_pkg.sv
fwd: ../rtl/hm_envelope_pkg.sv
fwd: ../rtl/hm_assert_off.sv
fwd: ../rtl/hm_ram_read.sv
fwd: ../rtl/hm_ram_1p.sv
fwd: ../rtl/hm_ram_2p.sv
fwd: abstract/hm_ecc_enc.sv
fwd: abstract/hm_ecc_dec.sv
fwd: ../rtl/hm_envelope_state.sv
fwd: fv_hm_envelope_state.sv
sat_stage: ../rtl/hm_pkg.sv
sat_stage: fv_env_sat_stage.sv
sat_stage_products: ../rtl/hm_pkg.sv
sat_stage_products: fv_env_sat_stage.sv
bucket: ../rtl/hm_pkg.sv
bucket: ../rtl/hm_meter_pkg.sv
bucket: ../rtl/hm_envelope_pkg.sv
bucket: ../rtl/hm_envelope_bucket.sv
bucket: fv_hm_envelope_bucket.sv
fv_env_saturation.sv
