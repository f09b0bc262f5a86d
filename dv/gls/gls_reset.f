+incdir+rtl
-f dv/models/models.f
dv/gls/gls_reset.sv
