// Offline handshake tests, included in tb_tests.svh

// Port counters of the offline tests
integer offline_r_beats[0:3];
integer offline_gap_max[0:3];
reg [63:0] offline_last_r[0:3];
reg [3:0] offline_gap_on;
reg [3:0] offline_watch_pc;
reg [63:0] offline_first_pc[0:3];
reg [63:0] offline_first_pc_cycle[0:3];

initial begin : offline_watch_init
  integer core;
  for (core = 0; core < 4; core = core + 1) begin
    offline_r_beats[core] = 0;
    offline_gap_max[core] = 0;
    offline_last_r[core] = 64'd0;
    offline_first_pc[core] = 64'd0;
    offline_first_pc_cycle[core] = 64'd0;
  end
  offline_gap_on = 4'd0;
  offline_watch_pc = 4'd0;
end

// Count each core's R beats, the longest gap between them, and the first PC retired after a release
always @(posedge clk) begin : offline_watch
  integer core;
  for (core = 0; core < 4; core = core + 1) begin
    if (s_axi_rvalid[core] && s_axi_rready[core]) begin
      offline_r_beats[core] = offline_r_beats[core] + 1;
      if (offline_gap_on[core] && cycle - offline_last_r[core] > offline_gap_max[core])
        offline_gap_max[core] = cycle - offline_last_r[core];
      offline_last_r[core] = cycle;
    end
    if (offline_watch_pc[core] && core_ret_valid[core*`CPO_RET_SLOTS]) begin
      offline_first_pc[core] = core_ret_pc[core*`CPO_RET_SLOTS*64+:64];
      offline_first_pc_cycle[core] = cycle;
      offline_watch_pc[core] = 1'b0;
    end
  end
end

// Start measuring the longest gap between a core's R beats
task automatic offline_gap_start(input integer core);
  begin
    offline_gap_max[core] = 0;
    offline_last_r[core] = cycle;
    offline_gap_on[core] = 1'b1;
  end
endtask

// Request a core offline and expect the acknowledge
task automatic offline_take(input integer core);
  integer answer;
  reg [8*128-1:0] text;
  begin
    offline_expect_outcome(core, 2'd1);
    offline_raise(core);
    offline_wait(core, 100000, answer);
    if (answer != 1) tb_error("an offline request that the block must accept was denied");
    $sformat(text, "core %0d offline: request seen in cycle %0d, drain_ack %0d, flush_ack %0d, ack %0d",
             core, offline_seen_at[core], offline_drain_at[core], offline_flush_at[core],
             offline_ack_at[core]);
    note(text);
  end
endtask

// Request a core offline and expect a denial in the cycle after the request
task automatic offline_denied(input integer core);
  integer answer;
  reg [8*128-1:0] text;
  begin
    offline_expect_outcome(core, 2'd2);
    offline_raise(core);
    offline_wait(core, 1000, answer);
    if (answer != 2) tb_error("an offline request that the block must deny was acknowledged");
    $sformat(text, "core %0d denied: request seen in cycle %0d, deny in cycle %0d", core,
             offline_seen_at[core], offline_deny_at[core]);
    note(text);
    offline_release(core);
    offline_expect_outcome(core, 2'd0);
  end
endtask

// Raise and drop an interrupt level of an isolated core, which must follow two cycles late
task automatic offline_check_irq(input integer core);
  reg [63:0] raised;
  reg [3:0] seen;
  begin
    @(negedge clk);
    irq_i[core*`CPO_IRQ_W+2] = 1'b1;
    raised = cycle;
    @(negedge clk);
    seen[0] = core_irq_o[core*`CPO_IRQ_W+2];
    @(negedge clk);
    seen[1] = core_irq_o[core*`CPO_IRQ_W+2];
    irq_i[core*`CPO_IRQ_W+2] = 1'b0;
    @(negedge clk);
    seen[2] = core_irq_o[core*`CPO_IRQ_W+2];
    @(negedge clk);
    seen[3] = core_irq_o[core*`CPO_IRQ_W+2];
    if (seen != 4'b0110) begin
      $display("[%0d] level raised in cycle %0d, core_irq_o in the four cycles after: %b", cycle,
               raised, {seen[0], seen[1], seen[2], seen[3]});
      tb_error("an isolated core's interrupt level did not follow irq_i two cycles late");
    end
  end
endtask

// Scan and reset an isolated core, release it, and check that it restarts at its reset vector
// while its partner keeps completing reads
task automatic offline_test_release(input integer core, input integer scan_cycles);
  integer partner;
  integer partner_beats;
  integer partner_retired;
  integer retired;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    partner = core ^ 1;
    partner_beats = offline_r_beats[partner];
    partner_retired = core_retired(partner);
    offline_check_irq(core);
    core_scramble(core, 1'b1);
    repeat (scan_cycles) @(negedge clk);
    core_reset_hold(core, 1'b1);
    repeat (4) @(negedge clk);
    core_scramble(core, 1'b0);
    core_reset_hold(core, 1'b0);
    repeat (8) @(negedge clk);
    $sformat(text, "core %0d isolated: partner took %0d R beats and retired %0d instructions meanwhile",
             core, offline_r_beats[partner] - partner_beats, core_retired(partner) - partner_retired);
    note(text);
    if (offline_r_beats[partner] == partner_beats)
      tb_error("the partner took no read data while the core was offline");
    if (core_retired(partner) == partner_retired)
      tb_error("the partner retired nothing while the core was offline");

    // Release and watch the first retired PC
    offline_watch_pc[core] = 1'b1;
    offline_release(core);
    retired = core_retired(core);
    start = cycle;
    while (offline_watch_pc[core]) begin
      @(negedge clk);
      if (cycle - start > 2000) fail("a released core retired nothing");
    end
    $sformat(text, "core %0d released in cycle %0d, first retired PC %h in cycle %0d, reset vector %h",
             core, offline_drop_at[core] + 64'd1, offline_first_pc[core],
             offline_first_pc_cycle[core], core_boot_pc(core));
    note(text);
    if (offline_first_pc[core] != core_boot_pc(core))
      tb_error("a released core did not restart at its reset vector");
    repeat (600) @(negedge clk);
    if (core_retired(core) - retired < 100) tb_error("a released core does not run its program");
    offline_expect_outcome(core, 2'd0);
  end
endtask

// Start a request of a core in cycle t and an APB access whose access phase is in cycle
// t + offset, and return once the access is answered
task automatic offline_access_at(input integer core, input integer offset, input write,
                                 input [11:0] addr, input [31:0] data, output [63:0] request_cycle);
  reg [63:0] target;
  begin
    @(negedge clk);
    request_cycle = cycle + 2;
    target = request_cycle + offset;
    fork
      begin
        while (cycle + 2 < target) @(negedge clk);
        apb_command(write, addr, data, write ? 4'hF : 4'h0, `TB_APB_ANY, 1'b0, 32'd0, 32'd0);
      end
      begin
        while (cycle + 1 < request_cycle) @(negedge clk);
        offline_want[core] = 1'b1;
      end
    join
    if (apb_cycle != target) tb_error("an APB access missed the cycle it was aimed at");
  end
endtask

// Drop a request in cycle r and place an APB access phase in cycle r + offset, from r + 1 on
task automatic offline_drop_access(input integer core, input integer offset, input write,
                                   input [11:0] addr, input [31:0] data, output [63:0] drop_cycle);
  reg [63:0] target;
  begin
    @(negedge clk);
    drop_cycle = cycle + 1;
    target = drop_cycle + offset;
    offline_want[core] = 1'b0;
    while (cycle + 2 < target) @(negedge clk);
    apb_command(write, addr, data, write ? 4'hF : 4'h0, `TB_APB_ANY, 1'b0, 32'd0, 32'd0);
    if (apb_cycle != target) tb_error("an APB access missed the cycle it was aimed at");
    while (offline_ack[core] || offline_deny[core]) @(negedge clk);
  end
endtask

// Every core offline and back in turn, then one core of each pair at once
task automatic test_offline_each_core;
  integer core;
  integer pair;
  begin
    run_cycles(1500);
    for (core = 0; core < 4; core = core + 1) begin
      offline_take(core);
      offline_test_release(core, 200);
    end
    note("a core of each pair offline at once");
    fork
      begin
        offline_take(1);
        offline_test_release(1, 300);
      end
      begin
        repeat (40) @(negedge clk);
        offline_take(2);
        offline_test_release(2, 300);
      end
    join
    for (pair = 0; pair < 2; pair = pair + 1) begin
      reg_expect(pair_reg(pair, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
      reg_expect(pair_reg(pair, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
      reg_expect(pair_reg(pair, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
      expect_no_fault(pair);
    end
    run_cycles(1000);
  end
endtask

// A core goes offline with dirty lines and a slow device read outstanding
task automatic test_offline_dirty_device;
  integer core;
  integer index;
  integer bad;
  integer dirty;
  integer partner_beats;
  integer beats_during_read;
  integer gap_during_read;
  integer entry;
  reg line_valid[0:3];
  reg [33:0] line_addr[0:3];
  reg [511:0] line_data[0:3];
  reg [63:0] line_mask[0:3];
  reg [63:0] start;
  reg [63:0] read_done;
  reg [127:0] mask;
  reg [8*128-1:0] text;
  begin
    core = 1;
    note("core 1 stores into write-back lines and loads from a device 600 cycles away");
    core_program(1, 10'd110, 10'd40, 10'd220, 10'd30, 10'd30, 10'd0);
    pair_slot[0].mem.dev_latency = 600;
    run_cycles(1500);

    // Wait for dirty lines and a device read that has left the core
    start = cycle;
    while (!(core_dirty(core) > 0 && core_device_read(core) && !core_slot[1].core.ar_pending)) begin
      @(negedge clk);
      if (cycle - start > 30000) fail("core 1 never held dirty lines with a device read outstanding");
    end
    dirty = core_dirty(core);
    $sformat(text, "requesting core 1 offline with %0d dirty lines and a device read outstanding",
             dirty);
    note(text);
    partner_beats = offline_r_beats[0];
    offline_gap_start(0);
    fork
      offline_take(core);
      begin
        while (core_device_read(core)) @(negedge clk);
        read_done = cycle;
        beats_during_read = offline_r_beats[0] - partner_beats;
        gap_during_read = offline_gap_max[0];
      end
      begin
        // The drained core's dirty lines are final, because its store buffer is empty
        while (!core_drain_ack[core]) @(negedge clk);
        for (entry = 0; entry < 4; entry = entry + 1) begin
          line_valid[entry] = core_slot[1].core.dirty_valid[entry];
          line_addr[entry] = core_slot[1].core.dirty_line[entry];
          line_data[entry] = core_slot[1].core.dirty_data[entry];
          line_mask[entry] = core_slot[1].core.dirty_mask[entry];
        end
      end
    join
    $sformat(text, "device read answered in cycle %0d, the partner took %0d R beats meanwhile, longest gap %0d cycles",
             read_done, beats_during_read, gap_during_read);
    note(text);
    if (read_done < offline_seen_at[core]) tb_error("the device read was answered before the request");
    if (offline_drain_at[core] < read_done) tb_error("drain_ack came before the device read was answered");
    if (beats_during_read == 0) tb_error("the partner took no read data while the device read waited");
    if (gap_during_read > 300) tb_error("the partner's reads stalled behind the device read");
    if (core_dirty(core) != 0) tb_error("core 1 still holds dirty lines after the flush");

    // Every byte of the dirty lines held at drain_ack is in memory
    bad = 0;
    dirty = 0;
    for (entry = 0; entry < 4; entry = entry + 1)
      if (line_valid[entry]) begin
        dirty = dirty + 1;
        for (index = 0; index < 64; index = index + 1)
          if (line_mask[entry][index] &&
              pair_slot[0].mem.mem[{line_addr[entry][9:0], index[5:4]}][index[3:0]*8+:8] !==
              line_data[entry][index*8+:8])
            bad = bad + 1;
      end
    $sformat(text, "%0d dirty lines held at drain_ack, %0d of their bytes missing from memory", dirty,
             bad);
    note(text);
    if (dirty == 0) tb_error("core 1 held no dirty line when it drained");
    if (bad != 0) tb_error("dirty lines of the offline core did not reach memory before the ack");

    // Every write of core 1 has its B, so its region matches the reference model
    note("comparing core 1's memory region with the reference model");
    bad = 0;
    for (index = 1024; index < 2048; index = index + 1) begin
      mask = ~strb_bits(pair_slot[0].ref_model.loose[index]);
      if ((pair_slot[0].ref_model.rmem[index] & mask) !== (pair_slot[0].mem.mem[index] & mask)) begin
        if (bad < 4)
          $display("[%0d] fabric 0 address %h holds %h, expected %h", cycle, `TB_MEM_BASE + index * 16,
                   pair_slot[0].mem.mem[index] & mask, pair_slot[0].ref_model.rmem[index] & mask);
        bad = bad + 1;
      end
    end
    if (bad != 0) tb_error("core 1's memory differs from the reference model after the flush");

    // The partner keeps reading while core 1 is isolated, and core 1 restarts with fast devices
    pair_slot[0].mem.dev_latency = 0;
    offline_gap_start(0);
    offline_test_release(core, 400);
    $sformat(text, "longest gap between the partner's R beats while isolated: %0d cycles",
             offline_gap_max[0]);
    note(text);
    if (offline_gap_max[0] > 300) tb_error("the partner's reads stalled while core 1 was isolated");
    offline_gap_on[0] = 1'b0;
    expect_no_fault(0);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
  end
endtask

// MODE_REQ writes against an offline window: the tie in the request cycle, every cycle of the
// drain, flush and isolation, and the cycles around the window's close
task automatic test_offline_mode_window;
  integer round;
  integer core;
  integer writes;
  integer refused;
  integer index;
  integer gaps;
  reg [63:0] request_cycle;
  reg [63:0] drop_cycle;
  reg [63:0] access[0:511];
  reg error[0:511];
  reg [31:0] before_value;
  reg [31:0] after_value;
  reg [31:0] value;
  reg [8*128-1:0] text;
  begin
    run_cycles(600);

    note("MODE_REQ for split mode in the request cycle: the write is taken, the request denied");
    offline_expect_outcome(1, 2'd2);
    offline_access_at(1, 0, 1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_SPLIT, request_cycle);
    if (apb_rsp_err) tb_error("a MODE_REQ write in the request cycle was refused");
    while (!offline_deny[1]) @(negedge clk);
    @(negedge clk);
    offline_release(1);

    note("MODE_REQ for lock mode in the request cycle: the pair enters lock, the request is denied");
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_SKEW), 32'd2);
    reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd64);
    reg_write(pair_reg(0, `CPO_REG_INTERVAL), 32'd1024);
    ref_image_words(0, 64);
    offline_expect_outcome(0, 2'd2);
    offline_access_at(0, 0, 1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_LOCK, request_cycle);
    if (apb_rsp_err) tb_error("a MODE_REQ write in the request cycle was refused");
    while (!offline_deny[0]) @(negedge clk);
    @(negedge clk);
    offline_release(0);
    wait_mode(0, `CPO_MODE_LOCK, 200000);
    in_lock[0] = 1'b1;
    run_cycles(1500);
    exit_lock(0);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd2, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
    run_cycles(500);

    // Three rounds with writes three cycles apart, starting one cycle later each round, so that
    // each cycle of a window, counted from its request, gets a write in one of them
    for (round = 0; round < 3; round = round + 1) begin
      core = (round == 1) ? 0 : 1;
      reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), before_value);
      $sformat(text, "round %0d: core %0d requests offline, MODE_REQ for lock from cycle t + %0d on",
               round, core, round + 1);
      note(text);
      offline_expect_outcome(core, 2'd1);
      offline_access_at(core, round + 1, 1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_LOCK,
                        request_cycle);
      access[0] = apb_cycle;
      error[0] = apb_rsp_err;
      writes = 1;
      while (!(offline_ack[core] && cycle > offline_ack_at[core] + 20) && writes < 500) begin
        apb_command(1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_LOCK, 4'hF, `TB_APB_ANY, 1'b0,
                    32'd0, 32'd0);
        access[writes] = apb_cycle;
        error[writes] = apb_rsp_err;
        writes = writes + 1;
      end
      if (!offline_ack[core]) fail("the offline request was not acknowledged under MODE_REQ writes");

      // The stream hit every third cycle from t + round + 1 through the acknowledge
      gaps = 0;
      for (index = 1; index < writes; index = index + 1)
        if (access[index] != access[index-1] + 64'd3) gaps = gaps + 1;
      $sformat(text, "round %0d: writes in every third cycle from t + %0d to t + %0d, ack in t + %0d",
               round, access[0] - request_cycle, access[writes-1] - request_cycle,
               offline_ack_at[core] - request_cycle);
      note(text);
      if (gaps != 0 || access[0] != request_cycle + round + 1 || access[writes-1] < offline_ack_at[core])
        tb_error("the MODE_REQ stream left a cycle of its residue without a write");

      // Writes that are refused for their value are not counted
      if (round == 0) begin
        note("in the window: MODE_REQ of value 2 and FAULT_CLEAR of value 2 are refused uncounted");
        apb_command(1'b1, pair_reg(0, `CPO_REG_MODE_REQ), 32'd2, 4'hF, `TB_APB_REFUSED, 1'b0, 32'd0,
                    32'd0);
        apb_command(1'b1, pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd2, 4'hF, `TB_APB_REFUSED, 1'b0,
                    32'd0, 32'd0);
        reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), value);
        if (value != before_value + writes)
          tb_error("CNT_REFUSED counted a write refused for its value");
        note("in the window: FAULT_CLEAR of value 1 is refused and counted");
        apb_command(1'b1, pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1, 4'hF, `TB_APB_REFUSED, 1'b0,
                    32'd0, 32'd0);
        reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), value);
        if (value != before_value + writes + 1)
          tb_error("CNT_REFUSED did not count a FAULT_CLEAR refused in the window");
        before_value = before_value + 1;
      end

      // Place one write beside the window's close: r + 1 for lock, r + 2 or r + 3 for split
      if (round == 0)
        offline_drop_access(core, 1, 1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_LOCK,
                            drop_cycle);
      else if (round == 1)
        offline_drop_access(core, 2, 1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_SPLIT,
                            drop_cycle);
      else
        offline_drop_access(core, 3, 1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_SPLIT,
                            drop_cycle);
      access[writes] = apb_cycle;
      error[writes] = apb_rsp_err;
      writes = writes + 1;
      if (offline_drop_at[core] != drop_cycle) tb_error("the monitor saw the request fall in another cycle");

      // Refused exactly from t + 1 to r + 1
      refused = 0;
      for (index = 0; index < writes; index = index + 1) begin
        if (error[index] != (access[index] > request_cycle && access[index] <= drop_cycle + 64'd1)) begin
          $display("[%0d] MODE_REQ access in cycle %0d (t %0d, r %0d) answered with PSLVERR %b",
                   cycle, access[index], request_cycle, drop_cycle, error[index]);
          tb_error("a MODE_REQ write was answered against the offline window");
        end
        if (error[index]) refused = refused + 1;
      end
      reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), after_value);
      $sformat(text, "round %0d: %0d writes from cycle %0d, %0d refused, CNT_REFUSED rose by %0d",
               round, writes, access[0], refused, after_value - before_value);
      note(text);
      if (after_value - before_value != refused) tb_error("CNT_REFUSED does not count the refused writes");
      reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
      offline_expect_outcome(core, 2'd0);
      run_cycles(300);
    end

    reg_expect(pair_reg(0, `CPO_REG_CNT_ENTRY), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd2, 32'hFFFF_FFFF);
    expect_no_fault(0);
  end
endtask

// A pair fault in an offline window: the handshake goes on, FAULT_CLEAR is refused until the
// window closes, and the released core stays drained until the clear. In the second round the
// hung flush times out in fault mode instead.
task automatic test_offline_pair_fault;
  integer round;
  integer answer;
  integer held_lines;
  integer retired[0:1];
  reg [31:0] refused_before;
  reg [31:0] value;
  reg [63:0] target;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_0A10);
    offline_timeouts(0, 32'h1010_0A10);
    for (round = 0; round < 2; round = round + 1) begin
      enter_lock(0, 2, 64, 1024);
      run_cycles(2000);

      note("halting pair 0, then leaving lock while the fabric holds writes");
      @(negedge clk);
      target = core_spec(0);
      if (core_spec(1) > target) target = core_spec(1);
      core_halt_at(0, target + 64'd64);
      core_halt_at(1, target + 64'd64);
      start = cycle;
      while (!(core_quiet(0) && core_quiet(1) && core_slot[0].core.halted() &&
               core_slot[1].core.halted())) begin
        @(negedge clk);
        if (cycle - start > 60000) fail("pair 0 did not go quiet after halting");
      end
      pair_slot[0].mem.write_stall = 1'b1;
      exit_lock(0);
      held_lines = pair_slot[0].ref_model.ln_commit - pair_slot[0].ref_model.ln_head;
      $sformat(text, "%0d committed lines wait in the gate", held_lines);
      note(text);
      if (held_lines == 0) tb_error("no committed line waits in the gate after the exit");

      note("core 1 goes offline during the post-exit drain, and its flush hangs");
      core_hang(1, 1'b0, 1'b1);
      offline_expect_outcome(1, (round == 0) ? 2'd1 : 2'd3);
      offline_raise(1);
      start = cycle;
      while (!core_flush_req[1]) begin
        @(negedge clk);
        if (cycle - start > 5000) begin
          core_report(1);
          fail("core 1 did not reach its flush during the post-exit drain");
        end
      end
      repeat (20) @(negedge clk);

      note("a drained line gets SLVERR, and the pair faults in the window");
      fabric_error_at(0, 0);
      pair_slot[0].mem.write_stall = 1'b0;
      wait_fault(20000);
      offline_hold[1] = 1'b1;
      reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_WRITE_ERROR},
                 32'hFFFF_FFFF);
      reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'h0200_0000 | {`CPO_PH_FAULT, 4'd0} | `CPO_MODE_FAULT,
                 32'h0300_01F3);
      if (offline_ack[1]) tb_error("the offline core was acknowledged while its flush hung");
      if (core_drain_req[1:0] != 2'b11) tb_error("the faulted pair does not hold both cores drained");
      reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), refused_before);

      if (round == 0) begin
        note("the flush completes in fault mode and the acknowledge follows");
        core_hang(1, 1'b0, 1'b0);
        offline_wait(1, 5000, answer);
        if (answer != 1) tb_error("the offline core was not acknowledged in fault mode");

        note("FAULT_CLEAR and MODE_REQ in the window are refused and counted");
        apb_command(1'b1, pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1, 4'hF, `TB_APB_REFUSED, 1'b0,
                    32'd0, 32'd0);
        apb_command(1'b1, pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_SPLIT, 4'hF, `TB_APB_REFUSED,
                    1'b0, 32'd0, 32'd0);
        reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), refused_before + 32'd2, 32'hFFFF_FFFF);
        reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_WRITE_ERROR},
                   32'hFFFF_FFFF);
        if (fault_o !== `CPO_FAULT_FATAL) tb_error("fault_o left 2'b10 after a refused clear");
        refused_before = refused_before + 32'd2;

        note("releasing core 1 in fault mode: drain_req stays high");
        offline_test_release_held(1);
      end else begin
        note("the hung flush times out in fault mode: deny, with drain_req held");
        offline_wait(1, 5000, answer);
        if (answer != 2) tb_error("the hung flush in fault mode was not denied");
        $sformat(text, "flush wait from cycle %0d, deny in cycle %0d", offline_drain_at[1] + 64'd1,
                 offline_deny_at[1]);
        note(text);
        if (offline_deny_at[1] != offline_drain_at[1] + 64'd1026)
          tb_error("the flush timeout in fault mode was not 2^10 cycles");
        core_hang(1, 1'b0, 1'b0);
        offline_release(1);
        reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd1, 32'hFFFF_FFFF);
      end
      if (core_drain_req[1:0] != 2'b11) tb_error("a core of the faulted pair left drained at the release");
      offline_hold[1] = 1'b0;
      offline_expect_outcome(1, 2'd0);

      note("clearing the fault, then both cores run");
      core_halt_at(0, 64'hFFFF_FFFF_FFFF_FFFF);
      core_halt_at(1, 64'hFFFF_FFFF_FFFF_FFFF);
      clear_fault(0);
      retired[0] = core_retired(0);
      retired[1] = core_retired(1);
      run_cycles(2000);
      $sformat(text, "after the clear core 0 retired %0d and core 1 %0d instructions",
               core_retired(0) - retired[0], core_retired(1) - retired[1]);
      note(text);
      if (core_retired(0) - retired[0] < 100 || core_retired(1) - retired[1] < 100)
        tb_error("a core of the pair does not run after the clear");
      reg_read(pair_reg(0, `CPO_REG_CNT_REFUSED), value);
      if (value != refused_before) tb_error("the clear changed CNT_REFUSED");
      expect_no_fault(0);
    end
  end
endtask

// Scan, reset and release a core of a faulted pair, which stays drained
task automatic offline_test_release_held(input integer core);
  begin
    offline_check_irq(core);
    core_scramble(core, 1'b1);
    repeat (100) @(negedge clk);
    core_reset_hold(core, 1'b1);
    repeat (4) @(negedge clk);
    core_scramble(core, 1'b0);
    core_reset_hold(core, 1'b0);
    repeat (8) @(negedge clk);
    offline_release(core);
    repeat (200) @(negedge clk);
  end
endtask

// Requests denied at once, each counted, with no fault and the core running on
task automatic test_offline_deny_modes;
  integer count;
  integer retired;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    count = 0;
    run_cycles(800);

    note("partner offline: core 1 asks while core 0 is acknowledged");
    offline_take(0);
    offline_denied(1);
    count = count + 1;
    offline_release(0);
    offline_expect_outcome(0, 2'd0);

    note("partner in its window: core 1 asks one cycle after core 0");
    offline_expect_outcome(0, 2'd1);
    offline_expect_outcome(1, 2'd2);
    fork
      offline_raise(0);
      begin
        @(negedge clk);
        offline_raise(1);
      end
    join
    while (!offline_deny[1]) @(negedge clk);
    @(negedge clk);
    if (offline_seen_at[1] != offline_seen_at[0] + 64'd1) tb_error("the two requests were not one cycle apart");
    offline_release(1);
    count = count + 1;
    while (!offline_ack[0]) @(negedge clk);
    offline_release(0);

    note("both cores of pair 0 in the same cycle: the even core wins");
    offline_expect_outcome(0, 2'd1);
    offline_expect_outcome(1, 2'd2);
    fork
      offline_raise(0);
      offline_raise(1);
    join
    while (!(offline_ack[0] && offline_deny[1])) @(negedge clk);
    @(negedge clk);
    if (offline_seen_at[0] != offline_seen_at[1]) tb_error("the two requests were not in the same cycle");
    offline_release(1);
    offline_release(0);
    count = count + 1;

    note("pair 0 locked: both cores are denied");
    setup_boot(0);
    enter_lock(0, 3, 64, 1024);
    run_cycles(500);
    offline_denied(0);
    offline_denied(1);
    count = count + 2;

    note("a request in mid-exit is denied");
    request_mode(0, `CPO_MODE_SPLIT);
    offline_denied(1);
    count = count + 1;
    wait_mode(0, `CPO_MODE_SPLIT, 200000);
    in_lock[0] = 1'b0;
    run_cycles(500);

    note("a request in mid-entry, with a split request queued behind the entry, is denied");
    request_mode(0, `CPO_MODE_LOCK);
    reg_write(pair_reg(0, `CPO_REG_MODE_REQ), `CPO_MODE_SPLIT);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'h0000_1000, 32'h0003_1000);
    offline_denied(0);
    count = count + 1;
    offline_denied(1);
    count = count + 1;
    wait_mode(0, `CPO_MODE_SPLIT, 200000);
    reg_expect(pair_reg(0, `CPO_REG_CNT_EXIT), 32'd2, 32'hFFFF_FFFF);

    note("the other pair takes a core offline meanwhile");
    offline_take(3);
    offline_test_release(3, 100);

    $sformat(text, "%0d denials expected on pair 0", count);
    note(text);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), count, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);
    expect_no_fault(1);
    retired = core_retired(1);
    start = cycle;
    run_cycles(500);
    if (core_retired(1) == retired) tb_error("a denied core stopped running");
  end
endtask

// Drain and flush waits that time out end in a denial, with no fault
task automatic test_offline_deny_timeout;
  integer answer;
  integer offset;
  integer retired;
  reg [8*128-1:0] text;
  begin
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_0808);
    offline_timeouts(0, 32'h1010_0808);
    run_cycles(800);

    note("core 1 never drains: deny 2^8 + 1 cycles after the drain wait began");
    core_hang(1, 1'b1, 1'b0);
    offline_expect_outcome(1, 2'd3);
    offline_raise(1);
    while (!core_drain_req[1]) @(negedge clk);
    note("a TIMEOUT write during the wait leaves the running request alone");
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_0910);
    offline_wait(1, 2000, answer);
    if (answer != 2) tb_error("a drain that never finished was not denied");
    $sformat(text, "drain wait from cycle %0d, deny in cycle %0d", offline_seen_at[1] + 64'd1,
             offline_deny_at[1]);
    note(text);
    if (offline_deny_at[1] != offline_seen_at[1] + 64'd258) tb_error("the drain timeout was not 2^8 cycles");
    core_hang(1, 1'b0, 1'b0);
    offline_release(1);
    offline_expect_outcome(1, 2'd0);
    expect_no_fault(0);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    retired = core_retired(1);
    run_cycles(400);
    if (core_retired(1) - retired < 50) tb_error("core 1 does not run after its drain timed out");

    note("core 0 never flushes: deny 2^9 + 1 cycles after the flush wait began");
    offline_timeouts(0, 32'h1010_0910);
    core_hang(0, 1'b0, 1'b1);
    offline_expect_outcome(0, 2'd3);
    offline_raise(0);
    offline_wait(0, 4000, answer);
    if (answer != 2) tb_error("a flush that never finished was not denied");
    $sformat(text, "flush wait from cycle %0d, deny in cycle %0d", offline_drain_at[0] + 64'd1,
             offline_deny_at[0]);
    note(text);
    if (offline_deny_at[0] != offline_drain_at[0] + 64'd514) tb_error("the flush timeout was not 2^9 cycles");
    core_hang(0, 1'b0, 1'b0);
    offline_release(0);
    offline_expect_outcome(0, 2'd0);
    retired = core_retired(0);
    run_cycles(400);
    if (core_retired(0) - retired < 50) tb_error("core 0 does not run after its flush timed out");

    note("a TIMEOUT write with its access phase in t - 1 applies to the request, one in t does not");
    for (offset = 0; offset < 2; offset = offset + 1) begin
      reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_1008);
      offline_timeouts(0, (offset == 0) ? 32'h1010_1008 : 32'h1010_1009);
      core_hang(1, 1'b1, 1'b0);
      offline_expect_outcome(1, 2'd3);
      @(negedge clk);
      fork
        apb_command(1'b1, pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_1009, 4'hF, `TB_APB_OKAY, 1'b0,
                    32'd0, 32'd0);
        begin
          repeat (offset + 1) @(negedge clk);
          offline_want[1] = 1'b1;
        end
      join
      offline_wait(1, 2000, answer);
      $sformat(text, "TIMEOUT write in cycle %0d, request seen in cycle %0d, deny in cycle %0d", apb_cycle,
               offline_seen_at[1], offline_deny_at[1]);
      note(text);
      if (apb_cycle + offset != offline_seen_at[1]) tb_error("the TIMEOUT write missed its cycle");
      if (answer != 2) tb_error("a drain that never finished was not denied");
      core_hang(1, 1'b0, 1'b0);
      offline_release(1);
    end
    offline_expect_outcome(1, 2'd0);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_0910);
    offline_timeouts(0, 32'h1010_0910);

    note("pair 1: a drain timeout of core 2 while pair 0 runs");
    reg_write(pair_reg(1, `CPO_REG_TIMEOUT), 32'h1010_0808);
    offline_timeouts(1, 32'h1010_0808);
    core_hang(2, 1'b1, 1'b0);
    offline_expect_outcome(2, 2'd3);
    offline_raise(2);
    offline_wait(2, 2000, answer);
    if (answer != 2) tb_error("a drain that never finished was not denied");
    core_hang(2, 1'b0, 1'b0);
    offline_release(2);
    offline_expect_outcome(2, 2'd0);

    note("after the timeouts both cores of pair 0 still go offline");
    offline_take(1);
    offline_test_release(1, 100);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd4, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_CNT_OFFLINE_DENY), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);
    expect_no_fault(1);
  end
endtask

// Reset the block and the cores, with requests set for the first cycle after it
task automatic offline_reset(input integer cycles, input [3:0] requests);
  integer core;
  begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    @(negedge clk);
    for (core = 0; core < 4; core = core + 1) offline_want[core] = requests[core];
    @(posedge clk);
    rst_n <= 1'b1;
    in_lock = 2'b00;
  end
endtask

// Check that every handshake is idle and the counters are clear after a reset
task automatic offline_check_idle;
  integer pair;
  begin
    if (offline_ack != 4'd0 || offline_deny != 4'd0 || core_drain_req != 4'd0 || core_flush_req != 4'd0)
      tb_error("an offline handshake is not idle after the reset");
    for (pair = 0; pair < 2; pair = pair + 1) begin
      reg_expect(pair_reg(pair, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
      reg_expect(pair_reg(pair, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    end
    check_reset_rules();
  end
endtask

// Resets in the drain wait, the flush wait and isolation, and requests in cycle 0
task automatic test_offline_reset;
  integer answer;
  reg [8*128-1:0] text;
  begin
    check_device_pops = 1'b0;
    run_cycles(800);

    note("reset in the drain wait of core 1");
    core_hang(1, 1'b1, 1'b0);
    offline_raise(1);
    while (!core_drain_req[1]) @(negedge clk);
    repeat (10) @(negedge clk);
    offline_reset(3, 4'b0000);
    core_hang(1, 1'b0, 1'b0);
    repeat (2) @(negedge clk);
    offline_check_idle();
    run_cycles(600);
    offline_take(1);
    offline_test_release(1, 50);

    note("reset in the flush wait of core 0");
    core_hang(0, 1'b0, 1'b1);
    offline_raise(0);
    while (!core_flush_req[0]) @(negedge clk);
    repeat (10) @(negedge clk);
    offline_reset(2, 4'b0000);
    core_hang(0, 1'b0, 1'b0);
    repeat (2) @(negedge clk);
    offline_check_idle();
    run_cycles(600);

    note("reset while core 2 is isolated, its request held high, and cores 3 and 0 raised in reset");
    offline_take(2);
    core_scramble(2, 1'b1);
    repeat (50) @(negedge clk);
    core_scramble(2, 1'b0);
    offline_expect_outcome(2, 2'd1);
    offline_expect_outcome(3, 2'd2);
    offline_expect_outcome(0, 2'd1);
    offline_reset(3, 4'b1101);
    repeat (2) @(negedge clk);
    $sformat(text, "after the reset: requests seen in cycles %0d, %0d and %0d, drain_req %b in cycle %0d",
             offline_seen_at[0], offline_seen_at[2], offline_seen_at[3], core_drain_req, cycle);
    note(text);
    if (offline_seen_at[2] != 64'd0 || offline_seen_at[3] != 64'd0 || offline_seen_at[0] != 64'd0)
      tb_error("a request high in cycle 0 was not seen in cycle 0");
    if (cycle != 64'd1 || core_drain_req != 4'b0101 || offline_deny != 4'b1000)
      tb_error("the answers to the cycle 0 requests are not visible in cycle 1");
    offline_release(3);
    offline_wait(2, 5000, answer);
    if (answer != 1) tb_error("the request held across the reset was not acknowledged");
    offline_wait(0, 5000, answer);
    if (answer != 1) tb_error("the request raised in reset was not acknowledged");
    offline_test_release(2, 20);
    offline_test_release(0, 20);
    reg_expect(pair_reg(1, `CPO_REG_CNT_OFFLINE_DENY), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    check_reset_rules();
    expect_no_fault(0);
    expect_no_fault(1);
  end
endtask

// Read a register with its setup phase in cycle t + offset of a new request
task automatic offline_read_at(input integer core, input integer offset, input [11:0] addr,
                               output [31:0] data, output [63:0] request_cycle);
  begin
    offline_access_at(core, offset + 1, 1'b0, addr, 32'd0, request_cycle);
    data = apb_rsp_rdata;
  end
endtask

// STATUS[25:24] and CNT_OFFLINE_DENY by the setup cycle of their reads
task automatic test_offline_status;
  integer offset;
  integer answer;
  reg [63:0] request_cycle;
  reg [63:0] drop_cycle;
  reg [31:0] data;
  reg [31:0] count;
  reg [8*128-1:0] text;
  begin
    run_cycles(600);
    note("STATUS of pair 0 read with its setup phase in cycles t to t + 2 of core 1's request");
    for (offset = 0; offset < 3; offset = offset + 1) begin
      offline_expect_outcome(1, 2'd1);
      offline_read_at(1, offset, pair_reg(0, `CPO_REG_STATUS), data, request_cycle);
      $sformat(text, "setup in t + %0d: STATUS 0x%08h", offset, data);
      note(text);
      if (data[25:24] != ((offset == 0) ? 2'b00 : 2'b10)) tb_error("STATUS[25:24] is wrong early in the window");
      offline_wait(1, 5000, answer);
      reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'h0200_0000, 32'hFFFF_FFFF);
      reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);

      // Read beside the window's close: setup in r + 1, then r + 2, then r
      offline_drop_access(1, (offset == 0) ? 2 : (offset == 1) ? 3 : 1, 1'b0,
                          pair_reg(0, `CPO_REG_STATUS), 32'd0, drop_cycle);
      data = apb_rsp_rdata;
      $sformat(text, "setup in r + %0d: STATUS 0x%08h", (offset == 0) ? 1 : (offset == 1) ? 2 : 0,
               data);
      note(text);
      if (data[25:24] != ((offset == 1) ? 2'b00 : 2'b10)) tb_error("STATUS[25:24] is wrong at the window's close");
      offline_expect_outcome(1, 2'd0);
      run_cycles(200);
    end

    note("the partner's request in r + 1 is denied, in r + 2 accepted, and a new one at once after");
    for (offset = 1; offset < 3; offset = offset + 1) begin
      offline_take(1);
      offline_expect_outcome(0, (offset == 1) ? 2'd2 : 2'd1);
      @(negedge clk);
      offline_want[1] = 1'b0;
      drop_cycle = cycle + 64'd1;
      repeat (offset) @(negedge clk);
      offline_want[0] = 1'b1;
      offline_wait(0, 5000, answer);
      $sformat(text, "core 1 request fell in cycle %0d, core 0 request seen in cycle %0d", drop_cycle,
               offline_seen_at[0]);
      note(text);
      if (offline_seen_at[0] != drop_cycle + offset) tb_error("the partner's request missed its cycle");
      if (answer != ((offset == 1) ? 2 : 1)) tb_error("the partner's request was answered against the window");
      offline_release(0);
      offline_expect_outcome(0, 2'd0);
      offline_expect_outcome(1, 2'd0);
    end
    offline_take(1);
    offline_release(1);
    offline_want[1] = 1'b1;
    offline_expect_outcome(1, 2'd1);
    offline_wait(1, 100000, answer);
    if (offline_seen_at[1] != offline_drop_at[1] + 64'd3) tb_error("the new request was not seen in r + 3");
    if (answer != 1) tb_error("a request raised as soon as the window closed was denied");
    offline_release(1);
    offline_expect_outcome(1, 2'd0);

    note("STATUS of pair 1 with core 2 offline");
    offline_take(2);
    reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'h0100_0000, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    offline_release(2);
    offline_expect_outcome(2, 2'd0);

    note("CNT_OFFLINE_DENY read with its setup in the cycle after the deny rose");
    offline_take(0);
    reg_read(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), count);
    offline_expect_outcome(1, 2'd2);
    offline_read_at(1, 2, pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), data, request_cycle);
    if (data != count + 32'd1) tb_error("CNT_OFFLINE_DENY did not count a denial by the cycle after it");
    offline_release(1);
    offline_expect_outcome(1, 2'd0);
    offline_release(0);
    offline_expect_outcome(0, 2'd0);

    note("two denials in one cycle count two");
    setup_boot(0);
    enter_lock(0, 2, 64, 1024);
    reg_read(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), count);
    offline_expect_outcome(0, 2'd2);
    offline_expect_outcome(1, 2'd2);
    fork
      offline_raise(0);
      offline_raise(1);
    join
    while (!(offline_deny[0] && offline_deny[1])) @(negedge clk);
    @(negedge clk);
    if (offline_deny_at[0] != offline_deny_at[1]) tb_error("the two denials came in different cycles");
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), count + 32'd2, 32'hFFFF_FFFF);
    offline_release(0);
    offline_release(1);
    exit_lock(0);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), count + 32'd2, 32'hFFFF_FFFF);
    expect_no_fault(0);
  end
endtask

// Run the test named by test_name if it belongs here
task automatic run_offline_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "offline_each_core": test_offline_each_core();
      "offline_dirty_device": test_offline_dirty_device();
      "offline_mode_window": test_offline_mode_window();
      "offline_pair_fault": test_offline_pair_fault();
      "offline_deny_modes": test_offline_deny_modes();
      "offline_deny_timeout": test_offline_deny_timeout();
      "offline_reset": test_offline_reset();
      "offline_status": test_offline_status();
      default: found = 1'b0;
    endcase
  end
endtask
