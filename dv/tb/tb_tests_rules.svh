// Fault-clear, shadowed-setting and replay rule tests

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define RULES_PBOOT (`TB_CODE_BASE + 64'h2C0)
`define RULES_BOOT (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h6A0)

// Port observations of pair 0
reg rules_watch;
reg rules_cleared;
reg [63:0] rules_restore_start;
integer rules_next_word[0:1];
reg [63:0] rules_restore_end[0:1];
reg [63:0] rules_clear_first[0:1];
reg [1:0] rules_fault_seen;
reg [1:0] rules_prev_valid;
reg [9:0] rules_prev_addr[0:1];
reg [63:0] rules_prev_data[0:1];
reg [1:0] rules_word0_done;
reg [1:0] rules_late_flagged;
reg [63:0] rules_release_pc[0:1];
reg [63:0] rules_release_ctrl[0:1];
reg [63:0] rules_word0[0:1];
reg [1:0] rules_drain_last;
reg [63:0] rules_err_b_cycle;
reg [63:0] rules_retire_cycle;
reg [63:0] rules_both_ack_cycle;
reg rules_acks_last;
reg rules_count_open;
integer rules_open_min;
integer rules_open_max;
integer rules_open_count;
reg rules_dev_watch;
integer rules_skew;
reg [63:0] rules_dev_ar_cycle;
reg rules_dev_fabric;
integer rules_replays;
integer rules_new_reads;
integer rules_hold_min;
integer rules_replay_min;
reg rules_replay_open;

initial begin
  rules_watch = 1'b0;
  rules_cleared = 1'b0;
  rules_err_b_cycle = 64'd0;
  rules_retire_cycle = 64'd0;
  rules_both_ack_cycle = 64'd0;
  rules_acks_last = 1'b0;
  rules_count_open = 1'b0;
  rules_dev_watch = 1'b0;
  rules_dev_fabric = 1'b0;
  rules_replay_open = 1'b0;
  rules_drain_last = 2'b00;
  rules_skew = 1;
end

// Arm the restore and clear checks of pair 0
task automatic rules_arm;
  integer core;
  begin
    for (core = 0; core < 2; core = core + 1) begin
      rules_next_word[core] = 0;
      rules_restore_end[core] = 64'd0;
      rules_clear_first[core] = 64'd0;
      rules_release_pc[core] = 64'd0;
      rules_release_ctrl[core] = 64'hFFFF_FFFF_FFFF_FFFF;
    end
    rules_restore_start = 64'd0;
    rules_fault_seen = 2'b00;
    rules_prev_valid = 2'b00;
    rules_word0_done = 2'b00;
    rules_late_flagged = 2'b00;
    rules_cleared = 1'b0;
    rules_watch = 1'b1;
  end
endtask

function automatic [63:0] rules_boot_of(input integer core);
  rules_boot_of = (core == 0) ? `RULES_PBOOT : `RULES_BOOT;
endfunction

// Follow state transfers, device reads and checkpoint starts of pair 0
always @(posedge clk) begin : rules_monitor
  integer core;
  reg [9:0] addr;
  reg [63:0] data;
  reg taken;
  integer lines;
  integer latency;
  if (rst_n) begin
    for (core = 0; core < 2; core = core + 1) begin
      addr = core_st_addr[core*10+:10];
      data = core_st_wdata[core*64+:64];
      taken = core_st_valid[core] && core_st_ready[core] && core_st_write[core];
      if (taken && addr == 10'd0) rules_word0[core] = data;

      // Check restore and clear writes once a rollback has started
      if (rules_watch) begin
        if (fault_o == `CPO_FAULT_FATAL) rules_fault_seen[core] = 1'b1;

        // An image word newly presented from cycle r + 2 on, where fault_o first reads 2'b10
        if (rules_fault_seen[core] && rules_clear_first[core] == 64'd0 && core_st_valid[core] &&
            core_st_write[core] && addr != 10'd0 && addr < 10'd512 &&
            !(rules_prev_valid[core] && rules_prev_addr[core] == addr) && !rules_late_flagged[core]) begin
          $display("[%0d] rules: core%0d was offered image word %0d after the fault", cycle, core, addr);
          tb_error("an image word was presented to a state port after the fault");
          rules_late_flagged[core] = 1'b1;
        end

        if (taken && addr < 10'd512 &&
            (!rules_cleared || (rules_clear_first[core] == 64'd0 && addr != 10'd0 &&
                                addr == rules_next_word[core]))) begin
          if (addr == 10'd0 && core == 0 && rules_next_word[0] == 0) rules_restore_start = cycle;
          if (addr != rules_next_word[core]) begin
            $display("[%0d] rules: core%0d restore wrote word %0d, expected word %0d", cycle, core,
                     addr, rules_next_word[core]);
            tb_error("a restore wrote a word out of order or twice");
          end
          rules_next_word[core] = addr + 1;
          rules_restore_end[core] = cycle;
        end else if (taken && rules_cleared) begin
          if (rules_clear_first[core] == 64'd0) rules_clear_first[core] = cycle;
          if (addr == 10'd0) begin
            rules_word0_done[core] = 1'b1;
            if (data != rules_boot_of(core)) tb_error("the clear wrote a PC other than the boot address");
          end else if (addr == 10'd512) begin
            if (!rules_word0_done[core]) tb_error("the clear wrote the control word before the PC");
            if (data != 64'd0) tb_error("the clear wrote a control word other than 0");
          end else begin
            $display("[%0d] rules: core%0d took image word %0d after the clear's first write", cycle,
                     core, addr);
            tb_error("an image word was written after the clear's first state write");
          end
        end
        // Check that a write waiting for its core stays on the port unchanged
        if (rules_prev_valid[core] && (!core_st_valid[core] || !core_st_write[core] ||
                                       addr != rules_prev_addr[core] || data != rules_prev_data[core])) begin
          $display("[%0d] rules: core%0d state write of word %0d withdrawn or changed before it was taken",
                   cycle, core, rules_prev_addr[core]);
          tb_error("a state write changed before its core took it");
        end
        rules_prev_valid[core] = core_st_valid[core] && !core_st_ready[core] && core_st_write[core];
        rules_prev_addr[core] = addr;
        rules_prev_data[core] = data;
      end
    end

    // Record fabric error responses, retirement and drain acknowledges
    if (m_axi_bvalid[0] && m_axi_bready[0] && m_axi_bresp[1:0] != `CPO_RESP_OKAY)
      rules_err_b_cycle = cycle;
    if (core_ret_valid[0]) rules_retire_cycle = cycle;
    if (core_drain_ack[0] && core_drain_ack[1] && !rules_acks_last) rules_both_ack_cycle = cycle;
    rules_acks_last = core_drain_ack[0] && core_drain_ack[1];

    // Count open lines at each checkpoint start
    if (rules_count_open && core_drain_req[0] && !rules_drain_last[0]) begin
      lines = pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_commit;
      if (lines < rules_open_min) rules_open_min = lines;
      if (lines > rules_open_max) rules_open_max = lines;
      rules_open_count = rules_open_count + 1;
    end

    // Time device reads of the primary from AR to the fabric and to R
    if (rules_dev_watch) begin
      if (s_axi_arvalid[0] && s_axi_arready[0] && !s_axi_arcache[`CPO_CACHE_MODIFIABLE]) begin
        rules_dev_ar_cycle = cycle;
        rules_dev_fabric = 1'b0;
      end
      if (m_axi_arvalid[0] && m_axi_arready[0] && !m_axi_arid[6] &&
          !m_axi_arcache[`CPO_CACHE_MODIFIABLE]) begin
        latency = cycle - rules_dev_ar_cycle;
        rules_dev_fabric = 1'b1;
        rules_new_reads = rules_new_reads + 1;
        rules_replay_open = 1'b0;
        if (latency < rules_hold_min) rules_hold_min = latency;
      end
      // Take an R that never went to the fabric and carries data as a replay, even one that
      // arrives while the next checkpoint drains the core
      if (s_axi_rvalid[0] && s_axi_rready[0] && s_axi_rid[5:0] == `TB_DEV_RID && !rules_dev_fabric &&
          s_axi_rdata[127:0] != 128'd0) begin
        latency = cycle - rules_dev_ar_cycle;
        if (rules_replay_open) rules_replays = rules_replays + 1;
        if (latency < rules_replay_min) rules_replay_min = latency;
      end
    end
    rules_drain_last = core_drain_req[1:0];
  end
end

// Sample each core's PC and control word in the cycle it is released
always @(negedge clk) begin : rules_release_sampler
  if (rst_n) begin
    if (!core_drain_req[0] && rules_drain_last[0]) begin
      rules_release_pc[0] = core_slot[0].core.image[`TB_W_PC];
      rules_release_ctrl[0] = core_slot[0].core.control_word;
    end
    if (!core_drain_req[1] && rules_drain_last[1]) begin
      rules_release_pc[1] = core_slot[1].core.image[`TB_W_PC];
      rules_release_ctrl[1] = core_slot[1].core.control_word;
    end
  end
end

// Wait at a falling edge until the cycle count reaches a value
task automatic rules_wait_cycle(input [63:0] target);
  while (clk !== 1'b0 || cycle < target) @(negedge clk);
endtask

// Wait for pair 0 to leave a rollback, then count replayed reads
task automatic rules_wait_release;
  reg [63:0] limit;
  begin
    limit = cycle + 20000;
    while (!core_drain_req[0]) begin
      @(posedge clk);
      if (cycle > limit) fail("the rollback did not hold the primary");
    end
    while (core_drain_req[0]) begin
      @(posedge clk);
      if (cycle > limit) fail("the rollback did not release");
    end
    rules_replays = 0;
    rules_replay_open = 1'b1;
  end
endtask

// Re-enter lock with the settings already written
task automatic rules_enter(input integer skew);
  begin
    request_mode(0, `CPO_MODE_LOCK);
    wait_mode(0, `CPO_MODE_LOCK, 200000);
    in_lock[0] = 1'b1;
    repeat (skew + 4) @(posedge clk);
  end
endtask

// Program both cores of pair 0 alike
task automatic rules_program(input [9:0] store, input [9:0] store_line, input [9:0] dev_load);
  integer core;
  for (core = 0; core < 2; core = core + 1)
    core_program(core, 10'd110, 10'd40, store, store_line, dev_load, 10'd0);
endtask

// FAULT_CLEAR attempts every third cycle until one is taken
task automatic rules_clear_attempts(output [63:0] refused_cycle, output [63:0] taken_cycle);
  integer attempts;
  reg taken;
  begin
    taken = 1'b0;
    attempts = 0;
    refused_cycle = 64'd0;
    while (!taken) begin
      apb_command(1'b1, pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1, 4'hF, `TB_APB_ANY, 1'b0, 32'd0, 32'd0);
      if (apb_rsp_err) refused_cycle = apb_cycle;
      else taken = 1'b1;
      attempts = attempts + 1;
      if (attempts > 60) fail("no FAULT_CLEAR was taken");
    end
    taken_cycle = apb_cycle;
    rules_cleared = 1'b1;
  end
endtask

// A fault during a rollback's restore, then FAULT_CLEAR as early as it is taken
// Kind 0 lets the restore run again before its state-class timeout, kind 1 keeps the checker's
// state port stalled through the fault and the clear, and kind 2 faults on a drained write's
// error response. The state port is stalled because a restore of 512 words one a cycle can't
// outlast a state-class timeout that lets a 512-word entry through.
task automatic test_restore_fault_clear;
  integer iteration;
  integer kind;
  integer offset;
  integer exact;
  integer core;
  reg [63:0] anchor;
  reg [63:0] limit;
  reg [63:0] refused_cycle;
  reg [63:0] taken_cycle;
  integer accepted;
  reg [8*128-1:0] text;
  begin
    log_set_boot(0, `RULES_PBOOT, `RULES_BOOT);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h100B_1010);
    exact = 0;
    for (iteration = 0; iteration < 6; iteration = iteration + 1) begin
      kind = (iteration < 3) ? 0 : (iteration == 3) ? 1 : 2;
      offset = (iteration < 4) ? iteration % 3 : iteration - 1;
      enter_lock(0, 3, 512, 1024);
      run_cycles(1000);

      // Hold the fabric's write responses so that drained lines wait for B
      if (kind == 2) begin
        pair_slot[0].mem.b_hold = 1'b1;
        accepted = pair_slot[0].mem.writes_accepted;
        limit = cycle + 20000;
        while (pair_slot[0].mem.writes_accepted < accepted + 2) begin
          @(posedge clk);
          if (cycle > limit) fail("no drained write reached the fabric");
        end
      end

      $sformat(text, "kind %0d, offset %0d: diverging the checker", kind, offset);
      note(text);
      rules_arm();
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd3, 1'b0);
      limit = cycle + 40000;
      while (rules_next_word[(kind == 2) ? 0 : 1] < ((kind == 2) ? 101 : 301)) begin
        @(posedge clk);
        if (cycle > limit) fail("the rollback restore did not reach its mark");
      end
      @(negedge clk);
      anchor = rules_restore_start;
      if (kind == 2) begin
        note("releasing the held write responses, the first one with SLVERR");
        pair_slot[0].mem.b_error_next = 1'b1;
        pair_slot[0].mem.b_hold = 1'b0;
        while (rules_err_b_cycle <= anchor) @(negedge clk);
        rules_wait_cycle(rules_err_b_cycle + offset - 2);
      end else begin
        note("stalling the checker's state port");
        core_slot[1].core.st_stall = 1'b1;
        if (kind == 0) begin
          rules_wait_cycle(anchor + 1948);
          core_slot[1].core.st_stall = 1'b0;
        end
        rules_wait_cycle(anchor + 2034 + offset);
      end

      // Clear as early as the register file takes it
      rules_clear_attempts(refused_cycle, taken_cycle);
      in_lock[0] = 1'b0;
      core_disarm(1);
      repeat (4) @(posedge clk);
      $sformat(text, "restore began %0d, fault_o rose %0d, clear refused %0d, taken %0d, error B %0d",
               anchor, fault_cycle, refused_cycle, taken_cycle, rules_err_b_cycle);
      note(text);
      if (fault_cycle <= anchor) tb_error("no fault came during the restore");
      if (taken_cycle < fault_cycle) tb_error("a FAULT_CLEAR was taken before fault_o showed the fault");
      if (refused_cycle >= fault_cycle) tb_error("a FAULT_CLEAR was refused once fault_o showed the fault");
      if (taken_cycle == fault_cycle) exact = exact + 1;
      if (kind == 2 && fault_cycle != rules_err_b_cycle + 4)
        tb_error("fault_o did not rise 4 cycles after the error response");
      if (kind == 1) begin
        repeat (30) @(posedge clk);
        @(negedge clk);
        core_slot[1].core.st_stall = 1'b0;
      end
      wait_mode(0, `CPO_MODE_SPLIT, 100000);

      // Check the stopped restore and the clear's writes
      for (core = 0; core < 2; core = core + 1) begin
        $sformat(text, "core%0d: restore wrote words 0 to %0d, last in %0d, clear's first write %0d, released at 0x%016h",
                 core, rules_next_word[core] - 1, rules_restore_end[core], rules_clear_first[core],
                 rules_release_pc[core]);
        note(text);
        if (rules_clear_first[core] <= rules_restore_end[0] ||
            rules_clear_first[core] <= rules_restore_end[1])
          tb_error("the clear wrote a state port before the last restore write");
        if (rules_release_pc[core] != rules_boot_of(core) || rules_release_ctrl[core] != 64'd0)
          tb_error("a core was released without its boot address or with a control word set");
      end
      if (rules_next_word[0] != rules_next_word[1])
        tb_error("the restore wrote a different number of words into the two cores");
      if (rules_next_word[0] >= 512) tb_error("the restore finished, so the fault did not stop it");
      rules_watch = 1'b0;
      reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
      run_cycles(1000);
    end
    $sformat(text, "%0d of 6 clears were taken in the cycle fault_o rose, after a refusal", exact);
    note(text);
    if (exact < 2) tb_error("too few clears met the first cycle in which the clear is taken");
  end
endtask

// FAULT_CLEAR in fault mode against a new fault, its access cycle t stepped around the error
// response's cycle b. The new fault is raised in b + 2, so a clear in b + 2 or b + 3 is refused.
task automatic test_clear_meets_fault;
  integer step;
  integer delta;
  integer seen;
  reg [63:0] base;
  reg [63:0] limit;
  reg [31:0] detail;
  reg [31:0] refused_count;
  reg [31:0] rollbacks;
  reg [3:0] cause;
  integer count;
  reg refused_seen;
  reg [8*128-1:0] text;
  reg [15:0] covered;
  begin
    log_set_boot(0, `RULES_PBOOT, `RULES_BOOT);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd0);
    covered = 16'd0;
    for (step = 0; step < 7; step = step + 1) begin
      delta = step - 1;
      enter_lock(0, 2, 64, 1024);
      run_cycles(800);

      // Hold write responses, then fault on a divergence at retry limit 0
      note("holding the fabric's write responses");
      pair_slot[0].mem.b_hold = 1'b1;
      base = pair_slot[0].mem.writes_accepted;
      limit = cycle + 20000;
      while (pair_slot[0].mem.writes_accepted < base + 3) begin
        @(posedge clk);
        if (cycle > limit) fail("no drained write reached the fabric");
      end
      note("diverging the checker at retry limit 0");
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd10, 10'd0, 6'd5, 1'b0);
      wait_fault(20000);
      note("in fault mode, releasing an error response around a FAULT_CLEAR");
      in_lock[0] = 1'b0;
      core_disarm(1);
      reg_read(pair_reg(0, `CPO_REG_FAULT_DETAIL), detail);
      reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), refused_count);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);
      repeat (10) @(posedge clk);

      // Release an error response and write FAULT_CLEAR delta cycles after it
      // Count falling edges in each branch, because a shared wait task in two branches at once
      // stopped the simulator's clock
      @(negedge clk);
      fork
        begin
          repeat ((delta >= 1) ? 0 : 1 - delta) @(negedge clk);
          pair_slot[0].mem.b_error_next = 1'b1;
          pair_slot[0].mem.b_hold = 1'b0;
        end
        begin
          repeat ((delta >= 1) ? delta - 1 : 0) @(negedge clk);
          apb_command(1'b1, pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1, 4'hF, `TB_APB_ANY, 1'b0,
                      32'd0, 32'd0);
        end
      join
      refused_seen = apb_rsp_err;
      repeat (40) @(posedge clk);
      seen = apb_cycle - rules_err_b_cycle;
      if (seen >= 0 && seen < 16) covered[seen] = 1'b1;

      // Expect the outcome of the cycle that was reached
      cause = (seen == 2 || seen == 3) ? `CPO_CAUSE_RETRY_LIMIT : (seen <= 1) ? `CPO_CAUSE_WRITE_ERROR :
          `CPO_CAUSE_NONE;
      count = (seen == 2 || seen == 3) ? 2 : (seen <= 1) ? 1 : 0;
      $sformat(text, "error B in %0d, clear in %0d (b %0s %0d), PSLVERR %0d", rules_err_b_cycle, apb_cycle,
               (seen < 0) ? "-" : "+", (seen < 0) ? -seen : seen, refused_seen);
      note(text);
      if (refused_seen != (seen == 2 || seen == 3))
        tb_error("a FAULT_CLEAR met a new fault and got the wrong response");
      if (cause == `CPO_CAUSE_NONE) wait_mode(0, `CPO_MODE_SPLIT, 100000);
      reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {cause != `CPO_CAUSE_NONE, 27'd0, cause},
                 32'hFFFF_FFFF);
      reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), count, 32'hFFFF_FFFF);
      reg_expect(pair_reg(0, `CPO_REG_STATUS), (cause == `CPO_CAUSE_NONE) ? 32'd0 :
                 {11'd0, 1'b1, 11'd0, `CPO_PH_FAULT, 2'd0, `CPO_MODE_FAULT}, 32'h0010_01F3);
      reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), refused_count, 32'hFFFF_FFFF);
      reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks, 32'hFFFF_FFFF);
      if (cause == `CPO_CAUSE_RETRY_LIMIT)
        reg_expect(pair_reg(0, `CPO_REG_FAULT_DETAIL), detail, 32'hFFFF_FFFF);
      if ((fault_o == `CPO_FAULT_FATAL) != (cause != `CPO_CAUSE_NONE))
        tb_error("fault_o does not match the fault record");
      if (cause != `CPO_CAUSE_NONE) clear_fault(0);
      run_cycles(600);
    end
    if (!covered[1] || !covered[2] || !covered[3] || !covered[4])
      tb_error("the clears did not reach every cycle from b + 1 to b + 4");
  end
endtask

// Setting number n: 0 INTERVAL, 1 WATERMARK, 2 IDLE, 3 RETRY_LIMIT, 4 to 7 TIMEOUT classes
// The timeouts start at 2^10 because an entry drain in split mode with a full store buffer
// takes about 600 cycles against the fabric's backpressure.
function automatic [31:0] rules_setting_value(input integer setting, input integer phase);
  case (setting)
    0: rules_setting_value = phase ? 4096 : 512;
    1: rules_setting_value = phase ? 100 : 25;
    2: rules_setting_value = phase ? 10 : 8;
    3: rules_setting_value = phase ? 4 : 1;
    default: rules_setting_value = phase ? 11 : 10;
  endcase
endfunction

task automatic rules_write_setting(input integer setting, input [31:0] value);
  reg [7:0] offset;
  reg [31:0] data;
  begin
    offset = (setting == 0) ? `CPO_REG_INTERVAL : (setting == 1) ? `CPO_REG_WATERMARK :
        (setting == 2) ? `CPO_REG_IDLE : (setting == 3) ? `CPO_REG_RETRY_LIMIT : `CPO_REG_TIMEOUT;
    data = value;
    if (setting >= 4) begin
      data = 32'h1010_1010;
      data[(setting-4)*8+:5] = value;
    end
    reg_write(pair_reg(0, offset), data);
  end
endtask

// Show by its effect which value of a setting governs, ending in split mode
task automatic rules_effect(input integer setting, input integer value);
  reg [31:0] before_count;
  reg [31:0] after_count;
  integer retired;
  integer low;
  integer high;
  integer measured;
  integer lines;
  reg [63:0] began;
  reg [63:0] limit;
  reg [8*128-1:0] text;
  begin
    low = 0;
    high = 0;
    measured = 0;
    if (setting <= 1) begin
      // Count checkpoints against retired instructions, or open lines at each start
      reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), before_count);
      retired = core_retired(0);
      rules_open_min = 1 << 30;
      rules_open_max = 0;
      rules_open_count = 0;
      rules_count_open = 1'b1;
      run_cycles(12000);
      rules_count_open = 1'b0;
      reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), after_count);
      retired = core_retired(0) - retired;
      if (setting == 0) begin
        measured = after_count - before_count;
        low = retired / (value + 64) - 1;
        high = retired / value + 1;
      end else begin
        low = (value * 176) / 100;
        high = low + 16;
        measured = rules_open_min;
        if (rules_open_max > high || rules_open_count < 3) measured = -1;
      end
      $sformat(text, "%0d retired, %0d checkpoints, open lines at their starts %0d to %0d", retired,
               after_count - before_count, rules_open_min, rules_open_max);
      note(text);
    end else if (setting == 2) begin
      // Halt with lines open and time the idle checkpoint
      run_cycles(2000);
      @(negedge clk);
      limit = core_spec(0);
      if (core_spec(1) > limit) limit = core_spec(1);
      core_halt_at(0, limit + 64'd64);
      core_halt_at(1, limit + 64'd64);
      wait_quiet_core(0, 20000);
      wait_quiet_core(1, 20000);
      lines = pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_commit;
      began = drain_rise_cycle[0];
      limit = cycle + (1 << value) + 2000;
      while (drain_rise_cycle[0] == began) begin
        @(posedge clk);
        if (cycle > limit) fail("no idle checkpoint started");
      end
      measured = drain_rise_cycle[0] - rules_retire_cycle;
      low = 1 << value;
      high = low + 12;
      if (lines == 0) tb_error("the open epoch was empty, so no idle checkpoint was due");
      @(negedge clk);
      core_halt_at(0, 64'hFFFF_FFFF_FFFF_FFFF);
      repeat (3) @(negedge clk);
      core_halt_at(1, 64'hFFFF_FFFF_FFFF_FFFF);
      run_cycles(500);
    end else if (setting == 3) begin
      // Corrupt every checker retire beat and count rollbacks up to the fault
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), before_count);
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd1, 1'b1);
      wait_fault(200000);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), after_count);
      measured = after_count - before_count;
      low = value + 1;
      high = low;
      reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_RETRY_LIMIT}, 32'hFFFF_FFFF);
    end else begin
      // Hang one handshake class and time its fault from the phase start
      if (setting == 4) begin
        core_hang(0, 1'b1, 1'b0);
        core_hang(1, 1'b1, 1'b0);
      end else if (setting == 5) begin
        core_hang(0, 1'b0, 1'b1);
        core_hang(1, 1'b0, 1'b1);
        core_inject(1, `TB_INJ_RETIRE, cycle + 64'd10, 10'd0, 6'd13, 1'b0);
      end else if (setting == 6) begin
        core_slot[0].core.hang_state = 1'b1;
        core_slot[1].core.hang_state = 1'b1;
      end else begin
        run_cycles(2000);
        pair_slot[0].mem.write_stall = 1'b1;
        exit_lock(0);
        if (pair_slot[0].ref_model.ln_commit == pair_slot[0].ref_model.ln_head)
          tb_error("no committed line was left in the gate at the exit");
      end
      wait_fault(1 << 14);
      began = (setting == 4) ? drain_rise_cycle[0] : (setting == 5) ? flush_rise_cycle[0] :
          (setting == 6) ? rules_both_ack_cycle : both_release_cycle[0];
      measured = fault_cycle - began;
      low = (1 << value) - 2;
      high = (1 << value) + 4 + ((setting == 6) ? 2 : 0);
      reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, setting[3:0] - 4'd3}, 32'hFFFF_FFFF);
      core_hang(0, 1'b0, 1'b0);
      core_hang(1, 1'b0, 1'b0);
      core_slot[0].core.hang_state = 1'b0;
      core_slot[1].core.hang_state = 1'b0;
      pair_slot[0].mem.write_stall = 1'b0;
    end
    $sformat(text, "setting %0d at %0d: measured %0d, expected %0d to %0d", setting, value, measured, low,
             high);
    note(text);
    if (measured < low || measured > high) tb_error("a shadowed setting did not govern as its active value");

    // Return to split mode
    if (setting >= 3) begin
      core_disarm(1);
      in_lock[0] = 1'b0;
      limit = cycle + 60000;
      while (pair_slot[0].ref_model.ln_head != pair_slot[0].ref_model.ln_commit) begin
        @(posedge clk);
        if (cycle > limit) fail("the gate stopped draining in fault mode");
      end
      clear_fault(0);
    end else exit_lock(0);
    run_cycles(500);
  end
endtask

// Each shadowed setting written in lock governs only from the next entry
task automatic test_shadow_settings(input integer first, input integer last);
  integer index;
  integer setting;
  reg [8*128-1:0] text;
  begin
    log_set_boot(0, `RULES_PBOOT, `RULES_BOOT);
    for (index = first; index <= last; index = index + 1) begin
      // Take the gate class first, while no state transfer has been cut short
      setting = (first != 4) ? index : (index == 4) ? 7 : index - 1;
      rules_program((setting == 0) ? 10'd0 : (setting == 1) ? 10'd500 : 10'd110,
                    (setting == 0) ? 10'd0 : (setting == 1) ? 10'd300 : 10'd30, 10'd0);
      reg_write(pair_reg(0, `CPO_REG_IDLE), (setting == 2) ? 32'd12 : 32'd20);
      rules_write_setting(setting, rules_setting_value(setting, 0));
      enter_lock(0, 3, 64, (setting == 0) ? rules_setting_value(0, 0) : (setting <= 2) ? 65536 : 1024);
      $sformat(text, "setting %0d: writing %0d in lock", setting, rules_setting_value(setting, 1));
      note(text);
      rules_write_setting(setting, rules_setting_value(setting, 1));
      rules_effect(setting, rules_setting_value(setting, 0));
      rules_enter(3);
      rules_effect(setting, rules_setting_value(setting, 1));
    end
  end
endtask

// BOOT taken when an exit starts, PBOOT and BOOT when a fault clear starts
task automatic test_boot_taken;
  integer round;
  reg [63:0] first_boot[0:1];
  reg [63:0] second_boot[0:1];
  reg [31:0] status;
  reg [8*128-1:0] text;
  begin
    first_boot[0] = `TB_CODE_BASE + 64'h1A0;
    first_boot[1] = `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h3C4;
    second_boot[0] = `TB_CODE_BASE + 64'h8E8;
    second_boot[1] = `TB_CODE_BASE + `TB_CODE_STRIDE + 64'hA5C;
    setup_boot(0);
    rules_program(10'd0, 10'd0, 10'd0);
    enter_lock(0, 3, 64, 65536);
    for (round = 0; round < 4; round = round + 1) begin
      if (round == 1 || round == 3) rules_enter(3);
      if (round == 2) begin
        reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd0);
        rules_enter(3);
      end
      if (round == 0 || round == 2) log_set_boot(0, first_boot[0], first_boot[1]);
      if (round >= 2) begin
        core_inject(1, `TB_INJ_RETIRE, cycle + 64'd10, 10'd0, 6'd9, 1'b0);
        wait_fault(20000);
        core_disarm(1);
      end

      // Start the exit or clear, then write the other addresses while it runs
      note((round < 2) ? "requesting an exit" : "writing FAULT_CLEAR");
      rules_word0[0] = 64'd0;
      rules_word0[1] = 64'd0;
      if (round < 2) request_mode(0, `CPO_MODE_SPLIT);
      else reg_write(pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1);
      if (round == 0 || round == 2) begin
        log_set_boot(0, second_boot[0], second_boot[1]);
        reg_read(pair_reg(0, `CPO_REG_STATUS), status);
        $sformat(text, "STATUS 0x%08h after the new boot addresses were written", status);
        note(text);
        if ((round == 0 && (status[8:4] < `CPO_PH_CK_DRAIN || status[8:4] > `CPO_PH_EX_WRITE ||
                            status[12])) ||
            (round == 2 && (status[8:4] < `CPO_PH_FC_DRAIN || status[8:4] > `CPO_PH_FC_WRITE)))
          tb_error("the boot addresses were not rewritten while the exit or clear ran");
      end
      wait_mode(0, `CPO_MODE_SPLIT, 100000);
      in_lock[0] = 1'b0;
      repeat (4) @(posedge clk);
      $sformat(text, "round %0d: PC words 0x%016h and 0x%016h, released at 0x%016h and 0x%016h", round,
               rules_word0[0], rules_word0[1], rules_release_pc[0], rules_release_pc[1]);
      note(text);
      if (rules_word0[1] != ((round % 2) ? second_boot[1] : first_boot[1]) ||
          rules_release_pc[1] != rules_word0[1])
        tb_error("the checker did not start at the BOOT value taken when the exit or clear began");
      if (round >= 2 && (rules_word0[0] != ((round % 2) ? second_boot[0] : first_boot[0]) ||
                         rules_release_pc[0] != rules_word0[0]))
        tb_error("the primary did not start at the PBOOT value taken when the clear began");
      run_cycles(800);
    end
  end
endtask

// Replay with the log full of replay entries, then a faulty replayed AR
task automatic test_replay_full_log;
  integer round;
  reg [31:0] rollbacks;
  reg [31:0] count;
  reg [63:0] limit;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    rules_program(10'd0, 10'd0, 10'd40);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h0C10_1010);
    rules_skew = 16;
    enter_lock(0, 16, 64, 65536);
    rules_hold_min = 1 << 30;
    rules_replay_min = 1 << 30;
    rules_new_reads = 0;
    rules_dev_watch = 1'b1;
    run_cycles(3000);
    for (round = 0; round < 2; round = round + 1) begin
      // Fail the next checkpoint compare, which the full log requests
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);
      note((round == 0) ? "failing the next checkpoint compare" :
           "failing the next checkpoint compare, then the first replayed AR");
      core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd9, 6'd4, 1'b0);
      wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks, 40000, count);
      rules_wait_release();
      if (round == 1) begin
        core_inject_select(0, `TB_INJ_AR, cycle, 10'd0, 6'd0, `TB_SEL_DEVICE);
        wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks + 1, 20000, count);
        rules_wait_release();
      end
      limit = cycle + 40000;
      while (rules_replay_open) begin
        @(posedge clk);
        if (cycle > limit) fail("no new device read followed the replay");
      end
      $sformat(text, "round %0d: %0d reads answered from the log before the next fabric read", round,
               rules_replays);
      note(text);
      if (rules_replays != 8) tb_error("the replay did not answer eight logged reads");
      reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks + 1 + round, 32'hFFFF_FFFF);
      if (round == 1)
        reg_expect(pair_reg(0, `CPO_REG_MISMATCH_LANE), 32'd1 << `CPO_LANE_AR, 32'd1 << `CPO_LANE_AR);
      expect_no_fault(0);
      run_cycles(3000);
    end
    rules_dev_watch = 1'b0;
    $sformat(text, "shortest device read hold %0d cycles to the fabric, %0d to a replayed R, skew %0d",
             rules_hold_min, rules_replay_min, rules_skew);
    note(text);
    if (rules_new_reads == 0 || rules_hold_min < rules_skew + 4)
      tb_error("a new device read reached the fabric before its skew + 4 hold");
    if (rules_replay_min < rules_skew + 4) tb_error("a replayed device read was answered before its skew + 4 hold");
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), count);
    if (count < 4) tb_error("too few checkpoints committed around the replays");
    expect_no_fault(0);
  end
endtask

`undef RULES_PBOOT
`undef RULES_BOOT

// Run the test named by test_name if it belongs here
task automatic run_rules_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "restore_fault_clear": test_restore_fault_clear();
      "clear_meets_fault": test_clear_meets_fault();
      "shadow_triggers": test_shadow_settings(0, 3);
      "shadow_timeouts": test_shadow_settings(4, 7);
      "boot_taken": test_boot_taken();
      "replay_full_log": test_replay_full_log();
      default: found = 1'b0;
    endcase
  end
endtask
