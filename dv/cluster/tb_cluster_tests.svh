// Cluster tests

// Pair checks of Chirripo-DCLS
task automatic expect_pair_clean(input integer pair);
  begin
    reg_expect(pair_reg(pair, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
    if (fault_o !== 2'b01) tb_error("Chirripo-DCLS raised its fault");
  end
endtask

// A locked pair may be in a checkpoint, so only a split pair must be in its steady phase
task automatic expect_pair_mode(input integer pair, input [1:0] mode);
  reg [31:0] status;
  begin
    reg_read(pair_reg(pair, `CPO_REG_STATUS), status);
    if (status[1:0] !== mode || (mode == `CPO_MODE_SPLIT && status[8:4] !== `CPO_PH_SPLIT) ||
        status[25:24] !== 2'b00) begin
      $display("[%0d] pair %0d STATUS 0x%08h, expected mode %0d with no core offline", cycle,
               pair, status, mode);
      tb_error("a pair left its steady mode or shows a core offline");
    end
  end
endtask

task automatic read_pair(input integer pair, input [7:0] offset, output [31:0] value);
  reg_read(pair_reg(pair, offset), value);
endtask

// Poll a pair counter until it differs from a value
task automatic wait_counter_change(input integer pair, input [7:0] offset, input [31:0] old_value,
                                   input integer limit);
  reg [63:0] start;
  reg [31:0] value;
  begin
    start = cycle;
    read_pair(pair, offset, value);
    while (value == old_value) begin
      if (cycle - start > limit) fail("a pair counter did not change in time");
      repeat (8) @(negedge clk);
      read_pair(pair, offset, value);
    end
  end
endtask

// Reset the whole cluster and read the ID of each block in the first cycle after it
task automatic cluster_reset(input integer cycles);
  reg [8*128-1:0] text;
  begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    @(negedge clk);
    apb_cmd_write = 1'b0;
    apb_cmd_addr = `CPO_REG_ID;
    apb_cmd_wdata = 32'd0;
    apb_cmd_strb = 4'h0;
    apb_cmd_check = `TB_APB_OKAY;
    apb_cmd_compare = 1'b1;
    apb_cmd_expect = DCLS_ID;
    apb_cmd_mask = 32'hFFFF_FFFF;
    apb_cmd_valid = 1'b1;
    bist_cmd_write = 1'b0;
    bist_cmd_addr = `CPO_BIST_REG_ID;
    bist_cmd_wdata = 32'd0;
    bist_cmd_strb = 4'h0;
    bist_cmd_check = `TB_APB_OKAY;
    bist_cmd_compare = 1'b1;
    bist_cmd_expect = BIST_ID;
    bist_cmd_mask = 32'hFFFF_FFFF;
    bist_cmd_valid = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    while (apb_cmd_valid || bist_cmd_valid) @(negedge clk);
    $sformat(text, "cluster reset released, ID reads answered in cycles %0d and %0d", apb_cycle,
             bist_apb_cycle);
    note(text);
    if (apb_cycle != 64'd1 || bist_apb_cycle != 64'd1)
      tb_error("an APB read set up in cycle 0 was not answered in cycle 1");
    bist_tests_ended = 0;
    in_lock = 2'b00;
  end
endtask

// Registers of both blocks after a cluster reset
task automatic expect_reset_state;
  integer pair;
  begin
    bist_expect(`CPO_BIST_REG_STATUS, 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_IRQ_STATUS, 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_TEST_COUNT, 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_SIG_LO, 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_PATTERNS_DONE, 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_CORE, 32'd0, 32'hFFFF_FFFF);
    for (pair = 0; pair < 2; pair = pair + 1) begin
      reg_expect(pair_reg(pair, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
      reg_expect(pair_reg(pair, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
      expect_pair_clean(pair);
    end
    if (offline_req !== 4'd0 || offline_ack !== 4'd0 || core_test_mode !== 4'd0)
      tb_error("an offline handshake or test mode survived the cluster reset");
    if (patterns.outstanding != 0) tb_error("the pattern store still counts a burst after reset");
  end
endtask

// One test of core 1 while core 0 runs
task automatic test_basic;
  begin
    run_cycles(500);
    bist_run(1, RES_PASS);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    expect_pair_mode(0, `CPO_MODE_SPLIT);
    expect_pair_clean(0);
    final_checks(1'b1);
  end
endtask

// Core 1 of pair 0 under test in both modes, starting with dirty lines and a slow device read,
// then pair 0 through lock, a rollback and the exit
task automatic test_split_pair0;
  integer entry;
  integer index;
  integer bad;
  integer dirty;
  integer beats_before;
  reg line_valid[0:3];
  reg [33:0] line_addr[0:3];
  reg [511:0] line_data[0:3];
  reg [63:0] line_mask[0:3];
  reg [63:0] start;
  reg [63:0] go_cycle;
  reg [63:0] read_done;
  reg [63:0] drain_cycle;
  reg [63:0] ack_cycle;
  integer gap_during_read;
  reg [31:0] checkpoints;
  reg [8*128-1:0] text;
  begin
    note("core 1 stores into write-back lines and loads from a device 600 cycles away");
    core_program(1, 10'd110, 10'd40, 10'd220, 10'd30, 10'd30, 10'd0);
    pair_slot[0].mem.dev_latency = 600;
    b_mode = MODE_PRPG;
    b_chain_first = 1'b1;
    bist_prepare(1, RES_PASS);
    run_cycles(1500);

    // Wait for dirty lines and a device read that has left the core
    start = cycle;
    while (!(core_dirty(1) > 0 && core_device_read(1) && !core_slot[1].core.ar_pending)) begin
      @(negedge clk);
      if (cycle - start > 30000) fail("core 1 never held dirty lines with a device read outstanding");
    end
    $sformat(text, "starting the test of core 1 with %0d dirty lines and a device read outstanding",
             core_dirty(1));
    note(text);
    go_cycle = cycle;
    beats_before = r_beats[0];
    fork
      bist_go();
      begin
        while (core_device_read(1)) @(negedge clk);
        read_done = cycle;
        gap_during_read = r_gap_max[0];
      end
      begin
        // The drained core's dirty lines are final, because its store buffer is empty
        while (!core_drain_ack[1]) @(negedge clk);
        drain_cycle = cycle;
        for (entry = 0; entry < 4; entry = entry + 1) begin
          line_valid[entry] = core_slot[1].core.dirty_valid[entry];
          line_addr[entry] = core_slot[1].core.dirty_line[entry];
          line_data[entry] = core_slot[1].core.dirty_data[entry];
          line_mask[entry] = core_slot[1].core.dirty_mask[entry];
        end
        while (!offline_ack[1]) @(negedge clk);
        ack_cycle = cycle;
      end
    join

    // Every byte dirty at drain_ack is in memory when the ack rises, before core_reset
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
    $sformat(text, "device read answered in cycle %0d, drain_ack in %0d, offline_ack in %0d, %0d dirty lines, %0d bytes missing",
             read_done, drain_cycle, ack_cycle, dirty, bad);
    note(text);
    if (read_done < go_cycle) tb_error("the device read was answered before the test started");
    if (drain_cycle < read_done) tb_error("drain_ack came before the device read was answered");
    if (dirty == 0) tb_error("core 1 held no dirty line when it drained");
    if (bad != 0) tb_error("dirty lines of the core under test did not reach memory before the ack");
    if (core_dirty(1) != 0) tb_error("core 1 still holds dirty lines at the offline ack");
    if (r_beats[0] == beats_before) tb_error("core 0 took no read data while core 1 drained");
    if (gap_during_read > 300) tb_error("core 0's reads stalled behind core 1's device read");
    pair_slot[0].mem.dev_latency = 0;

    // Finish the pseudo-random test, then run a deterministic one
    bist_wait_end(400000);
    bist_check();
    expect_restart(1, 4000);
    note("deterministic test of core 1, 3 initialization steps, no chain test");
    b_mode = MODE_DET;
    b_init = 4'd3;
    b_chain_first = 1'b0;
    b_patterns = 25'd5;
    bist_start(1, RES_PASS);

    // A lock request for the pair is refused while its core is under test
    while (!core_test_mode[1]) @(negedge clk);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'h0200_0000, 32'h0300_0003);
    reg_refused(pair_reg(0, `CPO_REG_MODE_REQ), 32'd1, 4'hF);
    bist_wait_end(400000);
    bist_check();
    expect_restart(1, 4000);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    expect_pair_mode(0, `CPO_MODE_SPLIT);
    expect_pair_clean(0);

    // Lock, checkpoints, a rollback and the exit. Both cores of a locked pair must run the same
    // program mix, so core 1 goes back to core 0's.
    core_program(1, 10'd110, 10'd40, 10'd110, 10'd30, 10'd0, 10'd0);
    setup_boot(0);
    enter_lock(0, 3, 64, 1024);
    run_cycles(3000);
    read_pair(0, `CPO_REG_CNT_CKPT, checkpoints);
    $sformat(text, "%0d checkpoints in lock", checkpoints);
    note(text);
    if (checkpoints == 32'd0) tb_error("pair 0 took no checkpoint in lock");
    note("flipping a state word of the checker");
    core_inject(1, `TB_INJ_STATE, cycle + 64'd100, 10'd20, 6'd5, 1'b0);
    start = cycle;
    while (core_inj_count(1) == 0) begin
      @(negedge clk);
      if (cycle - start > 10000) fail("the injected divergence found no opportunity");
    end
    wait_counter_change(0, `CPO_REG_CNT_ROLLBACK, 32'd0, 60000);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    read_pair(0, `CPO_REG_CNT_CKPT, checkpoints);
    wait_counter_change(0, `CPO_REG_CNT_CKPT, checkpoints, 60000);
    note("rolled back and checkpointed again, leaving lock");
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd1, 32'hFFFF_FFFF);
    exit_lock(0);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ENTRY), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_EXIT), 32'd1, 32'hFFFF_FFFF);
    expect_pair_clean(0);
    expect_pair_clean(1);
    bist_expect(`CPO_BIST_REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
    final_checks(1'b1);
  end
endtask

// Every core in turn, lock entries of the other pair during a test and before one, and a
// request for a core of a locked pair
task automatic test_every_core;
  integer core;
  integer retired[0:3];
  integer resets;
  reg [31:0] checkpoints;
  reg [31:0] value;
  begin
    for (core = 0; core < 4; core = core + 1) begin
      b_mode = (core % 2 == 0) ? MODE_PRPG : MODE_DET;
      b_init = 4'd2;
      b_seed = mix64(seed + core) | 64'd1;
      b_base = b_base + 40'h400;
      if (core != 2) bist_run(core, RES_PASS);
      else begin
        // The other pair takes a lock request while core 2 is under test
        bist_start(core, RES_PASS);
        while (!core_test_mode[2]) @(negedge clk);
        note("pair 0 entering lock while core 2 is under test");
        setup_boot(0);
        enter_lock(0, 2, 64, 4096);
        bist_wait_end(400000);
        bist_check();
        expect_restart(core, 4000);
        exit_lock(0);
      end
    end
    for (core = 0; core < 2; core = core + 1) begin
      reg_expect(pair_reg(core, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
      expect_pair_mode(core, `CPO_MODE_SPLIT);
    end

    // Core 0 under test while pair 1 runs in lock
    setup_boot(1);
    enter_lock(1, 2, 64, 4096);
    run_cycles(2000);
    read_pair(1, `CPO_REG_CNT_CKPT, checkpoints);
    note("testing core 0 while pair 1 is locked");
    b_mode = MODE_DET;
    bist_run(0, RES_PASS);
    expect_pair_mode(1, `CPO_MODE_LOCK);
    read_pair(1, `CPO_REG_CNT_CKPT, value);
    if (value == checkpoints) tb_error("pair 1 took no checkpoint while core 0 was under test");
    reg_expect(pair_reg(1, `CPO_REG_CNT_ROLLBACK), 32'd0, 32'hFFFF_FFFF);

    // A request for a core of the locked pair is denied and disturbs nothing
    note("asking for core 3 of the locked pair");
    for (core = 0; core < 4; core = core + 1) retired[core] = core_retired(core);
    read_pair(1, `CPO_REG_CNT_CKPT, checkpoints);
    resets = cov.core_resets[3];
    b_mode = MODE_PRPG;
    bist_run(3, RES_DENIED);
    reg_expect(pair_reg(1, `CPO_REG_CNT_OFFLINE_DENY), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_CNT_ROLLBACK), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
    expect_pair_mode(1, `CPO_MODE_LOCK);
    run_cycles(3000);
    read_pair(1, `CPO_REG_CNT_CKPT, value);
    if (value == checkpoints) tb_error("pair 1 stopped checkpointing after the denied request");
    for (core = 0; core < 4; core = core + 1)
      if (core_retired(core) == retired[core]) tb_error("a core stopped around the denied request");
    if (cov.core_resets[3] != resets) tb_error("core 3 was reset although its request was denied");
    exit_lock(1);
    expect_pair_clean(0);
    expect_pair_clean(1);
    final_checks(1'b1);
  end
endtask

// Scan faults fail their tests and raise the BIST fault, while Chirripo-DCLS runs on
task automatic test_scan_fault;
  reg [31:0] checkpoints;
  reg [31:0] value;
  integer pass;
  begin
    setup_boot(0);
    enter_lock(0, 4, 64, 4096);
    run_cycles(2000);
    for (pass = 0; pass < 2; pass = pass + 1) begin
      read_pair(0, `CPO_REG_CNT_CKPT, checkpoints);
      if (pass == 0) begin
        note("core 3 with a stuck-at-1 flop in chain 17, expecting the good core's signature");
        scan_fault(3, `TB_FAULT_STUCK_AT, 17, 5, 1'b1);
        b_patterns = 25'd6;
        bist_start(3, RES_SIG_FAIL);
      end else begin
        note("core 2 with chain 40 broken at flop 7");
        scan_fault(2, `TB_FAULT_BROKEN, 40, 7, 1'b0);
        bist_start(2, RES_CHAIN_FAIL);
      end
      bist_fault_allowed = 1'b1;
      bist_wait_end(400000);

      // The BIST fault is raised and Chirripo-DCLS shows nothing of it
      @(negedge clk);
      if (bist_fault !== 2'b10) tb_error("the failing test did not raise the BIST fault_o");
      if (fault_o !== 2'b01) tb_error("Chirripo-DCLS raised its fault with the BIST controller's");
      reg_expect(`CPO_REG_FAULT_SUMMARY, 32'h4, 32'hFFFF_FFFF);
      expect_pair_mode(0, `CPO_MODE_LOCK);
      expect_pair_mode(1, `CPO_MODE_SPLIT);
      read_pair(0, `CPO_REG_CNT_CKPT, value);
      if (value == checkpoints) tb_error("pair 0 took no checkpoint during the failing test");
      reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd0, 32'hFFFF_FFFF);
      bist_check();
      bist_fault_allowed = 1'b0;
      expect_restart(b_core, 4000);
      scan_clear_faults(b_core);
    end

    note("core 2 again with its fault taken out");
    bist_run(2, RES_PASS);
    reg_expect(pair_reg(1, `CPO_REG_CNT_OFFLINE_DENY), 32'd0, 32'hFFFF_FFFF);
    exit_lock(0);
    expect_pair_clean(0);
    expect_pair_clean(1);
    final_checks(1'b1);
  end
endtask

// Cluster resets in the middle of a test and during an offline drain
task automatic test_reset_mid_test;
  integer core;
  reg [63:0] start;
  begin
    note("deterministic test of core 1, reset in its patterns");
    b_mode = MODE_DET;
    b_init = 4'd2;
    b_patterns = 25'd60;
    b_chain_first = 1'b0;
    bist_start(1, RES_PASS);
    start = cycle;
    while (!(core_test_mode[1] && scan_captures(1) - bist_captures_before >= 20 &&
             patterns.outstanding != 0)) begin
      @(negedge clk);
      if (cycle - start > 100000) fail("the test never reached its patterns with reads outstanding");
    end
    cluster_reset(6);
    expect_reset_state();
    for (core = 0; core < 4; core = core + 1) expect_restart(core, 4000);

    note("the same core tested again after the reset");
    b_patterns = 25'd4;
    bist_run(1, RES_PASS);

    note("test of core 0, reset while Chirripo-DCLS drains it");
    b_mode = MODE_PRPG;
    bist_start(0, RES_PASS);
    start = cycle;
    while (!(offline_req[0] && core_drain_req[0] && !offline_ack[0])) begin
      @(negedge clk);
      if (cycle - start > 10000) fail("core 0 was never seen draining for its test");
    end
    cluster_reset(3);
    expect_reset_state();
    for (core = 0; core < 4; core = core + 1) expect_restart(core, 4000);
    bist_run(0, RES_PASS);
    expect_pair_clean(0);
    expect_pair_clean(1);
    final_checks(1'b1);
  end
endtask

// Run the test named by test_name
task automatic run_cluster_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "cluster_basic": test_basic();
      "cluster_split_pair0": test_split_pair0();
      "cluster_every_core": test_every_core();
      "cluster_scan_fault": test_scan_fault();
      "cluster_reset_mid_test": test_reset_mid_test();
      default: found = 1'b0;
    endcase
  end
endtask
