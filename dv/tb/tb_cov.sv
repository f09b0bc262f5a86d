// Coverage points of the top-level testbench

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_cov (
    input wire clk,
    input wire rst_n,
    input wire [3:0] core_drain_req,
    input wire [3:0] core_flush_req,
    input wire [3:0] core_st_valid,
    input wire [3:0] core_st_ready,
    input wire [3:0] core_st_write,
    input wire [1:0] m_axi_awvalid,
    input wire [1:0] m_axi_awready,
    input wire [2*`CPO_FID_W-1:0] m_axi_awid,
    input wire [1:0] m_axi_bvalid,
    input wire [2*`CPO_RESP_W-1:0] m_axi_bresp,
    input wire [3:0] s_axi_awready,
    input wire [3:0] s_axi_awvalid,
    input wire [3:0] offline_req,
    input wire [3:0] offline_ack,
    input wire [3:0] offline_deny,
    input wire [1:0] fault_o
);

  integer drain_rises[0:3];
  integer flush_rises[0:3];
  integer state_writes[0:3];
  integer state_reads[0:3];
  integer gated_bursts[0:1];
  integer checker_writes[0:1];
  integer error_responses[0:1];
  integer core_stalls[0:3];
  integer both_drained;
  integer faults;
  reg [3:0] last_drain;
  reg [3:0] last_flush;
  reg [1:0] last_fault;

  initial begin : clear
    integer index;
    for (index = 0; index < 4; index = index + 1) begin
      drain_rises[index] = 0;
      flush_rises[index] = 0;
      state_writes[index] = 0;
      state_reads[index] = 0;
      core_stalls[index] = 0;
    end
    for (index = 0; index < 2; index = index + 1) begin
      gated_bursts[index] = 0;
      checker_writes[index] = 0;
      error_responses[index] = 0;
    end
    both_drained = 0;
    faults = 0;
    last_drain = 4'd0;
    last_flush = 4'd0;
    last_fault = `CPO_FAULT_OK;
  end

  // Count events
  always @(posedge clk) begin : count
    integer index;
    if (rst_n) begin
      for (index = 0; index < 4; index = index + 1) begin
        if (core_drain_req[index] && !last_drain[index]) drain_rises[index] = drain_rises[index] + 1;
        if (core_flush_req[index] && !last_flush[index]) flush_rises[index] = flush_rises[index] + 1;
        if (core_st_valid[index] && core_st_ready[index]) begin
          if (core_st_write[index]) state_writes[index] = state_writes[index] + 1;
          else state_reads[index] = state_reads[index] + 1;
        end
        if (s_axi_awvalid[index] && !s_axi_awready[index])
          core_stalls[index] = core_stalls[index] + 1;
      end
      for (index = 0; index < 2; index = index + 1) begin
        if (m_axi_awvalid[index] && m_axi_awready[index]) begin
          if (m_axi_awid[index*`CPO_FID_W+:`CPO_FID_W] == `CPO_NORMAL_FID)
            gated_bursts[index] = gated_bursts[index] + 1;
          if (m_axi_awid[index*`CPO_FID_W+`CPO_FID_W-1])
            checker_writes[index] = checker_writes[index] + 1;
        end
        if (m_axi_bvalid[index] && m_axi_bresp[index*2+1])
          error_responses[index] = error_responses[index] + 1;
      end
      if (core_drain_req == 4'hF) both_drained = both_drained + 1;
      if (fault_o == `CPO_FAULT_FATAL && last_fault == `CPO_FAULT_OK) faults = faults + 1;
      last_drain = core_drain_req;
      last_flush = core_flush_req;
      last_fault = fault_o;
    end
  end

  task automatic report;
    integer index;
    begin
      for (index = 0; index < 4; index = index + 1)
        $display("coverage core%0d: drains %0d flushes %0d state writes %0d reads %0d stalls %0d",
                 index, drain_rises[index], flush_rises[index], state_writes[index],
                 state_reads[index], core_stalls[index]);
      for (index = 0; index < 2; index = index + 1)
        $display("coverage pair%0d: gated bursts %0d checker writes %0d error responses %0d",
                 index, gated_bursts[index], checker_writes[index], error_responses[index]);
      $display("coverage: all four drained %0d cycles, faults %0d", both_drained, faults);
    end
  endtask

`ifndef __ICARUS__
  // Cover points for the simulators that count them
  cover property (@(posedge clk) rst_n && core_drain_req[0] && core_drain_req[2]);
  cover property (@(posedge clk) rst_n && core_flush_req[1] && !core_flush_req[0]);
  cover property (@(posedge clk) rst_n && core_st_valid[0] && core_st_write[0]);
  cover property (@(posedge clk) rst_n && m_axi_awvalid[0] && m_axi_awready[0] &&
                  m_axi_awid[`CPO_FID_W-1:0] == `CPO_NORMAL_FID);
  cover property (@(posedge clk) rst_n && m_axi_awvalid[1] && m_axi_awready[1] &&
                  m_axi_awid[2*`CPO_FID_W-1:`CPO_FID_W] == `CPO_NORMAL_FID);
  cover property (@(posedge clk) rst_n && fault_o == `CPO_FAULT_FATAL);
  cover property (@(posedge clk) rst_n && m_axi_bvalid[0] && m_axi_bresp[1]);
  cover property (@(posedge clk) rst_n && s_axi_awvalid[0] && !s_axi_awready[0]);

  // Offline handshake: each core offline, a core of each pair offline at once, a denial, and a
  // release that leaves the core drained in fault mode
  c_offline_core0 :
  cover property (@(posedge clk) rst_n && offline_ack[0]);
  c_offline_core1 :
  cover property (@(posedge clk) rst_n && offline_ack[1]);
  c_offline_core2 :
  cover property (@(posedge clk) rst_n && offline_ack[2]);
  c_offline_core3 :
  cover property (@(posedge clk) rst_n && offline_ack[3]);
  c_offline_both_pairs :
  cover property (@(posedge clk) rst_n && (offline_ack[0] || offline_ack[1]) &&
                  (offline_ack[2] || offline_ack[3]));
  c_offline_denied :
  cover property (@(posedge clk) rst_n && offline_deny != 4'd0);
  c_offline_release_held :
  cover property (@(posedge clk) rst_n && (offline_ack & ~offline_req & core_drain_req &
                                           ~core_flush_req) != 4'd0);

  // Corner cases of each pair
  tb_cov_pair pair0 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(tb_top.dut.g_pair[0].u_pair.u_seq.st_phase),
      .mode_req_valid(tb_top.dut.g_pair[0].u_pair.u_seq.mode_req_valid),
      .align_fail(tb_top.dut.g_pair[0].u_pair.u_seq.align_fail),
      .ckpt_done(tb_top.dut.g_pair[0].u_pair.u_seq.ckpt_done),
      .ckpt_match(tb_top.dut.g_pair[0].u_pair.u_seq.ckpt_match),
      .ckpt_req(tb_top.dut.g_pair[0].u_pair.u_seq.ckpt_req),
      .gate_full(tb_top.dut.g_pair[0].u_pair.u_gate.full),
      .device_read_held(tb_top.dut.g_pair[0].u_pair.u_gate.u_dev.valid_reg),
      .log_fault(tb_top.dut.g_pair[0].u_pair.u_seq.log_fault),
      .log_fault_cause(tb_top.dut.g_pair[0].u_pair.u_seq.log_fault_cause),
      .irq_sync(tb_top.dut.g_pair[0].u_pair.irq_sync)
  );

  tb_cov_pair pair1 (
      .clk(clk),
      .rst_n(rst_n),
      .phase(tb_top.dut.g_pair[1].u_pair.u_seq.st_phase),
      .mode_req_valid(tb_top.dut.g_pair[1].u_pair.u_seq.mode_req_valid),
      .align_fail(tb_top.dut.g_pair[1].u_pair.u_seq.align_fail),
      .ckpt_done(tb_top.dut.g_pair[1].u_pair.u_seq.ckpt_done),
      .ckpt_match(tb_top.dut.g_pair[1].u_pair.u_seq.ckpt_match),
      .ckpt_req(tb_top.dut.g_pair[1].u_pair.u_seq.ckpt_req),
      .gate_full(tb_top.dut.g_pair[1].u_pair.u_gate.full),
      .device_read_held(tb_top.dut.g_pair[1].u_pair.u_gate.u_dev.valid_reg),
      .log_fault(tb_top.dut.g_pair[1].u_pair.u_seq.log_fault),
      .log_fault_cause(tb_top.dut.g_pair[1].u_pair.u_seq.log_fault_cause),
      .irq_sync(tb_top.dut.g_pair[1].u_pair.irq_sync)
  );
`endif

endmodule

`ifndef __ICARUS__
// Corner cases of one pair; the two instances add their counts
module tb_cov_pair (
    input wire clk,
    input wire rst_n,
    input wire [`CPO_PH_W-1:0] phase,
    input wire mode_req_valid,
    input wire align_fail,
    input wire ckpt_done,
    input wire ckpt_match,
    input wire ckpt_req,
    input wire gate_full,
    input wire device_read_held,
    input wire log_fault,
    input wire [`CPO_CAUSE_W-1:0] log_fault_cause,
    input wire [2*`CPO_IRQ_W-1:0] irq_sync
);

  wire in_rollback = (phase == `CPO_PH_RB_FLUSH) || (phase == `CPO_PH_RB_RESTORE) ||
      (phase == `CPO_PH_RB_RELEASE);

  c_request_during_rollback :
  cover property (@(posedge clk) rst_n && mode_req_valid && in_rollback);
  c_mismatch_in_entry_readback :
  cover property (@(posedge clk) rst_n && align_fail);
  c_mismatch_in_checkpoint_readback :
  cover property (@(posedge clk) rst_n && ckpt_done && !ckpt_match);
  c_full_with_device_read_checkpoint :
  cover property (@(posedge clk) rst_n && gate_full && device_read_held && ckpt_req);
  c_diverging_replay :
  cover property (@(posedge clk) rst_n && log_fault && log_fault_cause == `CPO_CAUSE_REPLAY_DIVERGE);
  c_irq_in_release_cycle :
  cover property (@(posedge clk) rst_n && phase == `CPO_PH_EN_RELEASE &&
                  (irq_sync & ~$past(irq_sync)) != 0);

endmodule
`endif
