+incdir+dv/unit
+incdir+dv/model
dv/model/hm_ref_pkg.sv
dv/unit/tb_hm_gate.sv
