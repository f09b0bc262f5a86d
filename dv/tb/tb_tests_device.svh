// Device-read hold and commit-window tests

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Port observations of pair 0
reg device_hold_pending;
reg [63:0] device_hold_taken;
integer device_hold_count;
integer device_hold_min;
integer device_hold_max;
reg device_ckpt_open;
reg device_ckpt_acked;
reg device_window_seen;
reg device_window_committed;
reg device_window_retired;
reg device_window_rolled_back;
reg device_replay_seen;
reg [63:0] device_window_cycle;
reg [63:0] device_window_value;
reg [63:0] device_replay_value;
reg [63:0] device_primary_value;
integer device_window_commits;
integer device_flush_commits;
reg device_drain_last;
reg device_flush_last;

initial begin
  device_hold_pending = 1'b0;
  device_hold_taken = 64'd0;
  device_hold_count = 0;
  device_hold_min = 0;
  device_hold_max = 0;
  device_ckpt_open = 1'b0;
  device_ckpt_acked = 1'b0;
  device_window_seen = 1'b0;
  device_window_committed = 1'b0;
  device_window_retired = 1'b0;
  device_window_rolled_back = 1'b0;
  device_replay_seen = 1'b0;
  device_window_cycle = 64'd0;
  device_window_value = 64'd0;
  device_replay_value = 64'd0;
  device_primary_value = 64'd0;
  device_window_commits = 0;
  device_flush_commits = 0;
  device_drain_last = 1'b0;
  device_flush_last = 1'b0;
end

always @(posedge clk) begin : device_monitor
  integer slot;
  integer hold;
  reg locked;
  reg [63:0] value;
  if (rst_n) begin
    locked = pair_slot[0].ref_model.control_wt[0];

    // Time each locked device read from the primary's port to the fabric
    if (s_axi_arvalid[0] && s_axi_arready[0] && !s_axi_arcache[`CPO_CACHE_MODIFIABLE] && locked &&
        !device_hold_pending) begin
      device_hold_pending = 1'b1;
      device_hold_taken = cycle;
    end
    if (m_axi_arvalid[0] && device_hold_pending && locked && !m_axi_arid[6] &&
        log_is_device(m_axi_araddr[39:0])) begin
      hold = cycle - device_hold_taken;
      if (device_hold_count == 0 || hold < device_hold_min) device_hold_min = hold;
      if (device_hold_count == 0 || hold > device_hold_max) device_hold_max = hold;
      device_hold_count = device_hold_count + 1;
      device_hold_pending = 1'b0;
    end
    if (core_flush_req[0] || !locked) device_hold_pending = 1'b0;

    // Follow checkpoints, which raise drain_req without flush_req
    if (core_drain_req[0] && !device_drain_last && locked && !core_flush_req[0]) begin
      device_ckpt_open = 1'b1;
      device_ckpt_acked = 1'b0;
    end
    if (core_flush_req[0]) device_ckpt_open = 1'b0;
    if (device_ckpt_open && core_drain_ack[1:0] == 2'b11) device_ckpt_acked = 1'b1;

    // Catch a device R at the fabric after both acks and before the release
    if (m_axi_rvalid[0] && m_axi_rready[0] && m_axi_rid[5:0] == `TB_DEV_RID && device_ckpt_acked &&
        core_drain_req[0] && !device_window_seen) begin
      device_window_seen = 1'b1;
      device_window_cycle = cycle;
      device_window_commits = pair_slot[0].ref_model.commits;
      $display("[%0d] device: R of a device read at the fabric during a checkpoint compare", cycle);
    end

    // Record the primary's device values in the window and after the rollback
    if (s_axi_rvalid[0] && s_axi_rready[0] && s_axi_rid[5:0] == `TB_DEV_RID) begin
      value = s_axi_rdata[63:0] | s_axi_rdata[127:64];
      device_primary_value = value;
      if (device_window_seen && !device_window_committed && device_window_value == 64'd0)
        device_window_value = value;
      if (device_window_rolled_back && !device_replay_seen) begin
        device_replay_seen = 1'b1;
        device_replay_value = value;
      end
    end

    // Close the checkpoint at its release
    if (!core_drain_req[0] && device_drain_last && device_ckpt_open) begin
      device_ckpt_open = 1'b0;
      if (device_window_seen && !device_window_committed)
        device_window_committed = 1'b1;
    end

    // Note the held load's retirement and the rollback behind it
    if (device_window_committed && !device_window_retired)
      for (slot = 0; slot < `CPO_RET_SLOTS; slot = slot + 1)
        if (core_ret_valid[slot] && core_ret_insn[slot*32+4+:4] == `TB_K_DLD)
          device_window_retired = 1'b1;
    if (core_flush_req[0] && !device_flush_last && device_window_retired &&
        !device_window_rolled_back) begin
      device_window_rolled_back = 1'b1;
      device_flush_commits = pair_slot[0].ref_model.commits;
    end
    device_drain_last = core_drain_req[0];
    device_flush_last = core_flush_req[0];
  end
end

// Program both cores of pair 0 with ALU work and one device load every period instructions
task automatic device_script(input integer period);
  integer index;
  begin
    core_program(0, 10'd0, 10'd0, 10'd0, 10'd0, 10'd0, 10'd0);
    core_program(1, 10'd0, 10'd0, 10'd0, 10'd0, 10'd0, 10'd0);
    for (index = 0; index < period; index = index + 1)
      pair_script_entry(0, index, (index == period - 1) ? `TB_K_DLD : `TB_K_ALU,
                        `TB_DEV_BASE + 40'h080, 7'd0);
    pair_script_start(0, period, 1'b1);
  end
endtask

// Stop the programs and check device pops and faults
task automatic device_finish;
  begin
    halt_all();
    wait_quiet(60000);
    if (in_lock[0]) exit_lock(0);
    wait_quiet(60000);
    wait_fabric_idle(200000);
    log_check_pops(log_inflight_popped);
    expect_no_fault(0);
  end
endtask

// Hold of locked device reads from the primary's AR to the fabric at skew 1, 2 and 16
task automatic test_device_hold_skews;
  integer skews[0:2];
  integer index;
  integer skew;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    skews[0] = 1;
    skews[1] = 2;
    skews[2] = 16;
    setup_boot(0);
    device_script(40);
    run_cycles(500);
    for (index = 0; index < 3; index = index + 1) begin
      skew = skews[index];
      enter_lock(0, skew, 64, 65536);

      // Measure a fresh set of reads at this skew
      @(negedge clk);
      device_hold_pending = 1'b0;
      device_hold_count = 0;
      start = cycle;
      while (device_hold_count < 12) begin
        @(posedge clk);
        if (cycle - start > 40000) fail("too few device reads reached the fabric in lock");
      end
      $sformat(text, "skew %0d: %0d device reads held %0d to %0d cycles, required at least %0d",
               skew, device_hold_count, device_hold_min, device_hold_max, skew + 10);
      note(text);
      if (device_hold_min < skew + 10)
        tb_error("a locked device read reached the fabric before skew + 10 cycles had passed");
      exit_lock(0);
      run_cycles(300);
    end
    device_finish();
  end
endtask

// A device R between drain_ack and the commit, then a rollback in the next epoch
task automatic test_device_compare_replay;
  integer latencies[0:3];
  integer index;
  reg [31:0] count;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    latencies[0] = 120;
    latencies[1] = 60;
    latencies[2] = 240;
    latencies[3] = 400;
    setup_boot(0);
    device_script(53);
    enter_lock(0, 2, 512, 256);

    // Sweep the device latency until an R lands in a compare
    for (index = 0; index < 4 && !device_window_committed; index = index + 1) begin
      pair_slot[0].mem.dev_latency = latencies[index];
      $sformat(text, "device latency %0d cycles, waiting for its R inside a checkpoint compare",
               latencies[index]);
      note(text);
      start = cycle;
      while (!device_window_committed && cycle - start < 60000) @(posedge clk);
    end
    if (!device_window_committed) fail("no device R returned between drain_ack and the commit");
    $sformat(text, "R in cycle %0d, value 0x%016h at the primary, epoch committed by cycle %0d",
             device_window_cycle, device_window_value, release_cycle[0]);
    note(text);
    if (pair_slot[0].ref_model.commits != device_window_commits + 1)
      tb_error("the checkpoint of the window did not commit");

    // Diverge the checker once the held load has retired
    start = cycle;
    while (!device_window_retired) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("the held device load did not retire after the commit");
    end
    reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
    note("the held device load retired in the new epoch, diverging the checker");
    core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd11, 1'b0);
    wait_injection(1, 20000);
    wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count, 20000, count);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    start = cycle;
    while (!device_replay_seen) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("the replayed device load got no answer");
    end
    $sformat(text, "rollback after %0d commits, replayed value 0x%016h, first value 0x%016h",
             device_flush_commits, device_replay_value, device_window_value);
    note(text);
    if (device_flush_commits != device_window_commits + 1)
      tb_error("the rollback did not return to the epoch that began with the held load");
    if (device_window_value == 64'd0 || device_replay_value != device_window_value)
      tb_error("the replayed device load returned another value than its first read");
    run_cycles(2000);
    pair_slot[0].mem.dev_latency = 0;
    device_finish();
  end
endtask

// Run the test named by test_name if it belongs here
task automatic run_device_test(output reg found);
  begin
    found = 1'b1;
    if (test_name == "device_hold_skews") test_device_hold_skews();
    else if (test_name == "device_compare_replay") test_device_compare_replay();
    else found = 1'b0;
  end
endtask
