+incdir+rtl
+incdir+dv/unit/gate
-y rtl
+libext+.v
dv/unit/gate/tb_gate.sv
