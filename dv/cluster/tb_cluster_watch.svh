// Port watchers of the cluster testbench

// Read beats, their longest gap and the first retirement after a reset, per core
integer r_beats[0:3];
integer r_gap_max[0:3];
reg [63:0] r_last[0:3];
reg [3:0] r_gap_on;
reg [3:0] restart_armed;
reg [3:0] restart_seen;
reg [63:0] restart_pc[0:3];
reg [63:0] restart_cycle[0:3];
reg [3:0] last_core_reset;
reg last_rst_n;

initial begin : watch_init
  integer core;
  for (core = 0; core < 4; core = core + 1) begin
    r_beats[core] = 0;
    r_gap_max[core] = 0;
    r_last[core] = 64'd0;
    restart_pc[core] = 64'd0;
    restart_cycle[core] = 64'd0;
  end
  r_gap_on = 4'd0;
  restart_armed = 4'd0;
  restart_seen = 4'd0;
  last_core_reset = 4'd0;
  last_rst_n = 1'b0;
end

// Count read beats, and catch each core's first retirement once it leaves the BIST controller's
// reset or the cluster reset
always @(posedge clk) begin : core_watch
  integer core;
  for (core = 0; core < 4; core = core + 1) begin
    if (rst_n && s_axi_rvalid[core] && s_axi_rready[core]) begin
      r_beats[core] = r_beats[core] + 1;
      if (r_gap_on[core] && cycle - r_last[core] > r_gap_max[core])
        r_gap_max[core] = cycle - r_last[core];
      r_last[core] = cycle;
    end
    if (rst_n && restart_armed[core] && core_ret_valid[core*`CPO_RET_SLOTS]) begin
      restart_pc[core] = core_ret_pc[core*`CPO_RET_SLOTS*`CPO_RET_PC_W+:`CPO_RET_PC_W];
      restart_cycle[core] = cycle;
      restart_armed[core] = 1'b0;
      restart_seen[core] = 1'b1;
    end
    if ((rst_n && !core_reset[core] && last_core_reset[core]) || (rst_n && !last_rst_n)) begin
      restart_armed[core] = 1'b1;
      restart_seen[core] = 1'b0;
    end
  end
  last_core_reset = core_reset;
  last_rst_n = rst_n;
end

task automatic gap_start(input integer core);
  begin
    r_gap_max[core] = 0;
    r_last[core] = cycle;
    r_gap_on[core] = 1'b1;
  end
endtask

// Wait for a core's first retirement after its reset and check that it is the reset vector
task automatic expect_restart(input integer core, input integer limit);
  reg [63:0] start;
  reg [8*128-1:0] text;
  integer retired;
  begin
    start = cycle;
    while (!restart_seen[core]) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        core_report(core);
        fail("a core retired nothing after its reset");
      end
    end
    $sformat(text, "core %0d restarted in cycle %0d at %h, reset vector %h", core,
             restart_cycle[core], restart_pc[core], core_boot_pc(core));
    note(text);
    if (restart_pc[core] !== core_boot_pc(core))
      tb_error("a core did not restart at its reset vector");
    retired = core_retired(core);
    repeat (600) @(negedge clk);
    if (core_retired(core) - retired < 100) tb_error("a restarted core does not run its program");
  end
endtask

// Outputs of both blocks in reset, and the ports in cycles 0 and 1 after it. No test expects
// a fault of Chirripo-DCLS, and only the failing scan tests allow the BIST fault.
reg reset_edge_seen;
reg bist_fault_allowed;
reg fault_reported;

initial begin
  reset_edge_seen = 1'b0;
  bist_fault_allowed = 1'b0;
  fault_reported = 1'b0;
end

always @(posedge clk) begin : reset_watch
  if (!rst_n) begin
    if (reset_edge_seen) begin
      if (s_axi_awready != 4'd0 || s_axi_wready != 4'd0 || s_axi_arready != 4'd0 ||
          s_axi_bvalid != 4'd0 || s_axi_rvalid != 4'd0 || m_axi_awvalid != 2'd0 ||
          m_axi_wvalid != 2'd0 || m_axi_arvalid != 2'd0 || m_axi_bready != 2'd0 ||
          m_axi_rready != 2'd0 || core_drain_req != 4'd0 || core_flush_req != 4'd0 ||
          core_st_valid != 4'd0 || core_irq_o != '0 || offline_ack != 4'd0 ||
          offline_deny != 4'd0 || fault_o !== 2'b01) begin
        $display("[%0d] in reset: core readies %b %b %b, fabric valids %b %b %b, offline %b %b, fault_o %b",
                 cycle, s_axi_awready, s_axi_wready, s_axi_arready, m_axi_awvalid, m_axi_wvalid,
                 m_axi_arvalid, offline_ack, offline_deny, fault_o);
        tb_error("a Chirripo-DCLS output differs from its reset value in reset");
      end
      if (core_test_mode !== 4'd0 || core_scan_en !== 4'd0 || core_clk_en !== 4'hF ||
          core_scan_in !== '0 || core_reset !== 4'd0 || offline_req !== 4'd0 ||
          bist_axi_arvalid !== 1'b0 || bist_axi_rready !== 1'b0 || bist_apb_pready !== 1'b0 ||
          bist_irq !== 1'b0 || bist_fault !== 2'b01) begin
        $display("[%0d] in reset: test_mode %b scan_en %b clk_en %b core_reset %b offline_req %b ARVALID %b RREADY %b PREADY %b irq %b fault %b",
                 cycle, core_test_mode, core_scan_en, core_clk_en, core_reset, offline_req,
                 bist_axi_arvalid, bist_axi_rready, bist_apb_pready, bist_irq, bist_fault);
        tb_error("a BIST controller output differs from its reset value in reset");
      end
    end
    reset_edge_seen = 1'b1;
  end else begin
    if (cycle == 64'd0 && reset_edge_seen &&
        (s_axi_awready !== 4'h0 || s_axi_wready !== 4'h0 || s_axi_arready !== 4'h0 ||
         m_axi_bready !== 2'b00 || m_axi_rready !== 2'b00 || bist_axi_rready !== 1'b0))
      tb_error("an AXI ready output was high in cycle 0 after reset");
    if (cycle == 64'd1 &&
        (s_axi_awready !== 4'hF || s_axi_wready !== 4'hF || s_axi_arready !== 4'hF ||
         m_axi_bready !== 2'b11 || m_axi_rready !== 2'b11 || bist_axi_rready !== 1'b1 ||
         bist_apb_pready !== 1'b1))
      tb_error("an AXI ready or the BIST PREADY was low in cycle 1 after reset");
    if (cycle >= 64'd1) reset_edge_seen = 1'b0;
    if (fault_o !== 2'b01 && fault_o !== 2'b10) tb_error("fault_o is not a dual-rail code");
    if (bist_fault !== 2'b01 && bist_fault !== 2'b10)
      tb_error("the BIST fault_o is not a dual-rail code");
    if (!fault_reported && fault_o === 2'b10) begin
      fault_reported = 1'b1;
      tb_error("Chirripo-DCLS raised its fault");
    end
    if (!fault_reported && bist_fault === 2'b10 && !bist_fault_allowed) begin
      fault_reported = 1'b1;
      tb_error("the BIST controller raised its fault");
    end
  end
end
