+incdir+rtl
+incdir+dv/gls
dv/gls/gls_bist_reset.sv
