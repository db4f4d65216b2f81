[tasks]
bmc
prove
result
cover

[options]
timeout 2000
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 1
result: mode bmc
result: depth 12
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
result: abc bmc3
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang --no-implicit-memories -D FORMAL -D FV_SAMPLED --top fv_hm_gate_octets -G GATES=2 hm_pkg.sv hm_gate_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_scrub_hold.sv hm_gate_slot_scrub.sv hm_gate_decide.sv fv_hm_gate_octets.sv
cover: read_slang --no-implicit-memories -D FORMAL --top fv_hm_gate_octets -G GATES=2 hm_pkg.sv hm_gate_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_scrub_hold.sv hm_gate_slot_scrub.sv hm_gate_decide.sv fv_hm_gate_octets.sv
prove: read_slang --no-implicit-memories -D FORMAL -D FV_NO_DATA --top fv_hm_gate_octets -G GATES=2 hm_pkg.sv hm_gate_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_scrub_hold.sv hm_gate_slot_scrub.sv hm_gate_decide.sv fv_hm_gate_octets.sv
result: read_slang --no-implicit-memories -D FORMAL -D FV_RESULT --top fv_hm_gate_octets -G GATES=2 hm_pkg.sv hm_gate_pkg.sv hm_assert_off.sv hm_ram_2p.sv hm_ecc_enc.sv hm_ecc_dec.sv hm_ecc_join.sv hm_init.sv hm_scrub_hold.sv hm_gate_slot_scrub.sv hm_gate_decide.sv fv_hm_gate_octets.sv
bmc: select -assert-count 1 w:u_dut.count_sum
bmc: cutpoint w:u_dut.count_sum
select -assert-count 10 w:*.upset
cutpoint w:*.upset
select -assert-count 10 w:*.lost
cutpoint w:*.lost
prep -top fv_hm_gate_octets

[files]
../rtl/hm_pkg.sv
../rtl/hm_gate_pkg.sv
../rtl/hm_assert_off.sv
../rtl/hm_ram_2p.sv
abstract/hm_ecc_enc.sv
abstract/hm_ecc_dec.sv
../rtl/hm_ecc_join.sv
../rtl/hm_init.sv
../rtl/hm_scrub_hold.sv
../rtl/hm_gate_slot_scrub.sv
../rtl/hm_gate_decide.sv
fv_hm_gate_octets.sv
fv_common.svh
