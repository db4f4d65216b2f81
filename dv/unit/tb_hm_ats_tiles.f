+define+HM_RAM_TILES
+define+HM_RAM_MACROS
+define+FUNCTIONAL
+define+ATS_TB_FULL
-f dv/unit/tb_hm_ats.f
