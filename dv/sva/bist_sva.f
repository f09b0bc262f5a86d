dv/sva/cpo_sva_reset_guard.sv
dv/sva/cpo_bist_seq_sva.sv
dv/sva/cpo_bist_occ_sva.sv
dv/sva/cpo_bist_port_sva.sv
dv/sva/cpo_bist_fetch_sva.sv
dv/sva/cpo_bist_stim_sva.sv
dv/sva/cpo_bist_resp_sva.sv
dv/sva/cpo_bist_regs_sva.sv
dv/sva/cpo_bist_top_sva.sv
