[gold]
read_slang --no-implicit-memories -f gold/files.f --top hm_meter -G METERS=8 --blackboxed-module hm_ram_2p --blackboxed-module hm_ecc_dec --blackboxed-module hm_meter_bucket --blackboxed-module hm_meter_carry --blackboxed-module hm_meter_cfg --blackboxed-module hm_meter_ecc --blackboxed-module hm_meter_fwd --blackboxed-module hm_meter_latch --blackboxed-module hm_meter_mul --blackboxed-module hm_meter_stage --blackboxed-module hm_meter_time --blackboxed-module hm_meter_wb
prep -top hm_meter

[gate]
read_slang --no-implicit-memories -f gate/files.f --top hm_meter -G METERS=8 --blackboxed-module hm_ram_2p --blackboxed-module hm_ecc_dec --blackboxed-module hm_meter_bucket --blackboxed-module hm_meter_carry --blackboxed-module hm_meter_cfg --blackboxed-module hm_meter_ecc --blackboxed-module hm_meter_fwd --blackboxed-module hm_meter_latch --blackboxed-module hm_meter_mul --blackboxed-module hm_meter_stage --blackboxed-module hm_meter_time --blackboxed-module hm_meter_wb
prep -top hm_meter

[strategy sby]
use sby
depth 5
engine smtbmc yices

[collect *]
group *
