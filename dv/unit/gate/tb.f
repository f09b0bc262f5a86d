+incdir+rtl
+incdir+dv/unit/gate
-y rtl
+libext+.v
dv/sva/cpo_sva_reset_guard.sv
dv/sva/cpo_gate_sva.sv
dv/sva/cpo_gate_intake_sva.sv
dv/sva/cpo_gate_read_sva.sv
dv/sva/cpo_gate_fwd_sva.sv
dv/sva/cpo_gate_drain_sva.sv
dv/sva/cpo_gate_dev_sva.sv
dv/sva/cpo_pick_lowest_sva.sv
dv/unit/gate/tb_gate.sv
