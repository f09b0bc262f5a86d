dv/sva/cpo_sva_reset_guard.sv
dv/sva/cpo_align_sva.sv
dv/sva/cpo_axi_mux_sva.sv
dv/sva/cpo_axi_slice_sva.sv
dv/sva/cpo_chk_responder_sva.sv
dv/sva/cpo_ckpt_sva.sv
dv/sva/cpo_cmp_sva.sv
dv/sva/cpo_delay_line_sva.sv
dv/sva/cpo_fifo_sva.sv
dv/sva/cpo_gate_dev_sva.sv
dv/sva/cpo_gate_drain_sva.sv
dv/sva/cpo_gate_fwd_sva.sv
dv/sva/cpo_gate_intake_sva.sv
dv/sva/cpo_gate_read_sva.sv
dv/sva/cpo_gate_reserve_sva.sv
dv/sva/cpo_gate_sva.sv
dv/sva/cpo_log_sva.sv
dv/sva/cpo_offline_sva.sv
dv/sva/cpo_pick_lowest_sva.sv
dv/sva/cpo_regs_sva.sv
dv/sva/cpo_rep_sva.sv
dv/sva/cpo_ret_sig_sva.sv
dv/sva/cpo_seq_sva.sv
