+incdir+dv/unit
dv/unit/tb_hm_ram.sv
