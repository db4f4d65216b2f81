+incdir+dv/model
+incdir+dv/top
dv/model/hm_ref_pkg.sv
dv/model/hm_ref_top_pkg.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top.sv
