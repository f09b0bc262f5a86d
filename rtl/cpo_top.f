+incdir+rtl
rtl/cpo_sync.v
rtl/cpo_fifo.v
rtl/cpo_axi_slice.v
rtl/cpo_ram_1r1w.v
rtl/cpo_ram_1rw.v
rtl/cpo_pick_lowest.v
rtl/cpo_ret_sig.v
rtl/cpo_delay_line.v
rtl/cpo_chk_responder.v
rtl/cpo_rep.v
rtl/cpo_cmp.v
rtl/cpo_axi_mux.v
rtl/cpo_gate_intake.v
rtl/cpo_gate_read.v
rtl/cpo_gate_span.v
rtl/cpo_gate_fwd.v
rtl/cpo_gate_drain.v
rtl/cpo_gate_dev.v
rtl/cpo_gate.v
rtl/cpo_log.v
rtl/cpo_ckpt.v
rtl/cpo_align.v
rtl/cpo_seq.v
rtl/cpo_pair.v
rtl/cpo_regs.v
rtl/cpo_top.v
