[tasks]
prove

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -D FORMAL --top fv_hm_ecc hm_pkg.sv hm_ecc_enc.sv hm_ecc_dec.sv fv_hm_ecc.sv
prep -top fv_hm_ecc

[files]
../rtl/hm_pkg.sv
../rtl/hm_ecc_enc.sv
../rtl/hm_ecc_dec.sv
fv_hm_ecc.sv
