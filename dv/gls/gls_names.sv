// RTL names for the netlist

`include "cpo_defs.vh"

module gls_cmp_names;
  reg aw_part_reg;
endmodule

module gls_dev_names;
  reg valid_reg;
endmodule

module gls_gate_names;
  wire full;

  gls_dev_names u_dev ();
endmodule

module gls_seq_names;
  wire [`CPO_PH_W-1:0] st_phase;
  wire mode_req_valid;
  wire align_fail;
  wire ckpt_done;
  wire ckpt_match;
  wire ckpt_req;
  wire log_fault;
  wire [`CPO_CAUSE_W-1:0] log_fault_cause;
endmodule

module gls_pair_names;
  wire [2*`CPO_IRQ_W-1:0] irq_sync;

  gls_seq_names u_seq ();
  gls_gate_names u_gate ();
  gls_cmp_names u_cmp ();
endmodule

module gls_slot_names;
  gls_pair_names u_pair ();
endmodule

// Bind the few cpo_pair signals that the testbench and its coverage monitor name, because the
// netlist no longer has them. They hold X and drive nothing, so a test that relies on them
// can't be run at gate level.
bind cpo_top gls_slot_names g_pair[0:1] ();
