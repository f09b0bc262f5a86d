+incdir+rtl
dv/gls/gls_bist_reset.sv
