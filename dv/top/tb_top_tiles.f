+define+HM_RAM_TILES
+define+HM_RAM_MACROS
+define+FUNCTIONAL
-f dv/top/tb_top.f
