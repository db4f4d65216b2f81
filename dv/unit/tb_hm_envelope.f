+incdir+dv/unit
dv/unit/env_ref_pkg.sv
dv/unit/tb_hm_envelope.sv
