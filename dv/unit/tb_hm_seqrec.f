+incdir+dv/unit
dv/unit/seqrec_ref_pkg.sv
dv/unit/tb_hm_seqrec.sv
