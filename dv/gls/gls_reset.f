+incdir+rtl
+incdir+dv/tb
-f dv/models/models.f
dv/gls/gls_reset.sv
