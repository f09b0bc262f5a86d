+incdir+rtl
+incdir+dv/gls
+incdir+dv/tb
-f dv/models/models.f
dv/gls/gls_reset.sv
