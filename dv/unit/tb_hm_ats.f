+incdir+dv/unit
dv/unit/ats_ref_pkg.sv
dv/unit/tb_hm_ats.sv
