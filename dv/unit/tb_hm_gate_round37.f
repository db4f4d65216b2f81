+define+GATE_TB_ROUND37
-f dv/unit/tb_hm_gate.f
