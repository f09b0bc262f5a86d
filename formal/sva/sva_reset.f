formal/sva/cpo_seq_props_sva.sv
formal/sva/cpo_gate_props_sva.sv
formal/sva/cpo_commit_props_sva.sv
formal/sva/cpo_gate_reset_sva.sv
