+incdir+rtl
+incdir+dv/bist
-f dv/bist/tb_bist.f
