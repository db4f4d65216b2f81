[gold]
read_slang --no-implicit-memories -f gold/files.f --top hm_meter_cfg -G METERS=8 -G ADDR_W=3 -G GROUPS=2 -G GROUP_W=1 --blackboxed-module hm_ram_2p --blackboxed-module hm_ecc_dec
prep -top hm_meter_cfg

[gate]
read_slang --no-implicit-memories -f gate/files.f --top hm_meter_cfg -G METERS=8 -G ADDR_W=3 -G GROUPS=2 -G GROUP_W=1 --blackboxed-module hm_ram_2p --blackboxed-module hm_ecc_dec
prep -top hm_meter_cfg

[strategy sby]
use sby
depth 5
engine smtbmc yices

[collect *]
group *
