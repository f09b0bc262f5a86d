// Test sequences, included in tb_top

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

task automatic expect_counters_body(input integer pair, input integer entries, input integer exits,
                               input integer rollbacks);
  begin
    reg_expect(pair_reg(pair, `CPO_REG_CNT_ENTRY), entries, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, `CPO_REG_CNT_EXIT), exits, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, `CPO_REG_CNT_ROLLBACK), rollbacks, 32'hFFFF_FFFF);
  end
endtask

task automatic expect_no_fault_body(input integer pair);
  begin
    reg_expect(pair_reg(pair, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
    if (fault_o !== `CPO_FAULT_OK) tb_error("fault_o reports a fault");
  end
endtask

// Poll a register until it differs from a value
task automatic wait_change_body(input [11:0] addr, input [31:0] old_value, input integer limit,
                           output [31:0] value);
  reg [63:0] start;
  begin
    start = cycle;
    reg_read(addr, value);
    while (value == old_value) begin
      if (cycle - start > limit) begin
        $display("[%0d] 0x%03h still reads 0x%08h", cycle, addr, value);
        fail("a register did not change in time");
      end
      repeat (4) @(posedge clk);
      reg_read(addr, value);
    end
  end
endtask

task automatic wait_injection_body(input integer core, input integer limit);
  reg [63:0] start;
  begin
    start = cycle;
    while (core_inj_count(core) == 0) begin
      @(posedge clk);
      if (cycle - start > limit) fail("the injected divergence found no opportunity");
    end
  end
endtask

task automatic wait_fault_body(input integer limit);
  reg [63:0] start;
  begin
    start = cycle;
    while (fault_o !== `CPO_FAULT_FATAL) begin
      @(posedge clk);
      if (cycle - start > limit) fail("no fault was raised in time");
    end
    repeat (2) @(posedge clk);
  end
endtask

task automatic clear_fault_body(input integer pair);
  reg [63:0] primary_word;
  reg [63:0] checker_word;
  begin
    reg_write(pair_reg(pair, `CPO_REG_FAULT_CLEAR), 32'd1);
    wait_mode_body(pair, `CPO_MODE_SPLIT, 100000);
    in_lock[pair] = 1'b0;
    primary_word = (pair == 0) ? core_slot[0].core.control_word : core_slot[2].core.control_word;
    checker_word = (pair == 0) ? core_slot[1].core.control_word : core_slot[3].core.control_word;
    if (primary_word[`CPO_CTRL_WRITE_THROUGH] || checker_word[`CPO_CTRL_WRITE_THROUGH])
      tb_error("a control word was not cleared by the fault clear");
  end
endtask

// Outputs during reset and the AXI readies in cycles 0 and 1, as the monitor saw them
task automatic check_reset_rules;
  begin
    if (reset_outputs_bad) tb_error("an output was not at its reset value during reset");
    if (first_cycle_ready_bad) tb_error("an AXI ready output was high in cycle 0 after reset");
    if (second_cycle_ready_bad) tb_error("an AXI ready output was low in cycle 1 after reset");
  end
endtask

// Transfers offered in cycle 0 after a reset must be taken in cycle 1
task automatic check_early_offers(input [3:0] cores);
  integer core;
  reg [8*128-1:0] text;
  begin
    for (core = 0; core < 4; core = core + 1)
      if (cores[core]) begin
        $sformat(text, "core %0d: write offered in cycle 0 taken in cycle %0d, read in cycle %0d",
                 core, core_early_cycle(core), core_early_ar_cycle(core));
        note(text);
        if (core_early_cycle(core) != 64'd1 || core_early_ar_cycle(core) != 64'd1)
          tb_error("a transfer offered in cycle 0 after reset was not taken in cycle 1");
      end
  end
endtask

// Reset value of pair register number n, as {offset, value}
function automatic [39:0] reset_entry(input integer entry);
  case (entry)
    0: reset_entry = {`CPO_REG_MODE_REQ, 32'd0};
    1: reset_entry = {`CPO_REG_STATUS, 32'd0};
    2: reset_entry = {`CPO_REG_SKEW, 32'd2};
    3: reset_entry = {`CPO_REG_INTERVAL, 32'd4096};
    4: reset_entry = {`CPO_REG_WATERMARK, 32'd75};
    5: reset_entry = {`CPO_REG_RETRY_LIMIT, 32'd3};
    6: reset_entry = {`CPO_REG_IMAGE_WORDS, 32'd512};
    7: reset_entry = {`CPO_REG_TIMEOUT, 32'h1010_1010};
    8: reset_entry = {`CPO_REG_BOOT_LO, 32'd0};
    9: reset_entry = {`CPO_REG_BOOT_HI, 32'd0};
    10: reset_entry = {`CPO_REG_PBOOT_LO, 32'd0};
    11: reset_entry = {`CPO_REG_PBOOT_HI, 32'd0};
    12: reset_entry = {`CPO_REG_IDLE, 32'd12};
    13: reset_entry = {`CPO_REG_CNT_CKPT, 32'd0};
    14: reset_entry = {`CPO_REG_CNT_ROLLBACK, 32'd0};
    15: reset_entry = {`CPO_REG_CNT_ENTRY, 32'd0};
    16: reset_entry = {`CPO_REG_CNT_EXIT, 32'd0};
    17: reset_entry = {`CPO_REG_CNT_REFUSED, 32'd0};
    18: reset_entry = {`CPO_REG_CNT_PROTERR, 32'd0};
    19: reset_entry = {`CPO_REG_CNT_SELFTEST, 32'd0};
    20: reset_entry = {`CPO_REG_FAULT_CAUSE, 32'd0};
    21: reset_entry = {`CPO_REG_FAULT_DETAIL, 32'd0};
    22: reset_entry = {`CPO_REG_FAULT_COUNT, 32'd0};
    23: reset_entry = {`CPO_REG_FAULT_CLEAR, 32'd0};
    24: reset_entry = {`CPO_REG_MISMATCH_TIME, 32'd0};
    25: reset_entry = {`CPO_REG_MISMATCH_LANE, 32'd0};
    default: reset_entry = {`CPO_REG_CNT_OFFLINE_DENY, 32'd0};
  endcase
endfunction

// Write that a pair block must refuse, as {offset, strobes, value}
function automatic [43:0] refused_entry(input integer entry);
  case (entry)
    0: refused_entry = {8'h34, 4'hF, 32'd1};
    1: refused_entry = {`CPO_REG_CNT_OFFLINE_DENY, 4'hF, 32'd5};
    2: refused_entry = {`CPO_REG_STATUS, 4'hF, 32'd1};
    3: refused_entry = {`CPO_REG_CNT_CKPT, 4'hF, 32'd5};
    4: refused_entry = {`CPO_REG_CNT_ROLLBACK, 4'hF, 32'd5};
    5: refused_entry = {`CPO_REG_CNT_ENTRY, 4'hF, 32'd5};
    6: refused_entry = {`CPO_REG_CNT_EXIT, 4'hF, 32'd5};
    7: refused_entry = {`CPO_REG_CNT_REFUSED, 4'hF, 32'd5};
    8: refused_entry = {`CPO_REG_CNT_PROTERR, 4'hF, 32'd5};
    9: refused_entry = {`CPO_REG_CNT_SELFTEST, 4'hF, 32'd5};
    10: refused_entry = {`CPO_REG_FAULT_CAUSE, 4'hF, 32'h8000_0001};
    11: refused_entry = {`CPO_REG_FAULT_DETAIL, 4'hF, 32'd1};
    12: refused_entry = {`CPO_REG_FAULT_COUNT, 4'hF, 32'd1};
    13: refused_entry = {`CPO_REG_MISMATCH_TIME, 4'hF, 32'd1};
    14: refused_entry = {`CPO_REG_MISMATCH_LANE, 4'hF, 32'd1};
    15: refused_entry = {`CPO_REG_SKEW, 4'b0111, 32'd5};
    16: refused_entry = {`CPO_REG_SKEW, 4'b0001, 32'd5};
    17: refused_entry = {`CPO_REG_BOOT_LO, 4'b1110, 32'hFFFF_FFFF};
    18: refused_entry = {`CPO_REG_SKEW, 4'hF, 32'd0};
    19: refused_entry = {`CPO_REG_SKEW, 4'hF, 32'd17};
    20: refused_entry = {`CPO_REG_SKEW, 4'hF, 32'h22};
    21: refused_entry = {`CPO_REG_INTERVAL, 4'hF, 32'd255};
    22: refused_entry = {`CPO_REG_INTERVAL, 4'hF, 32'd65537};
    23: refused_entry = {`CPO_REG_INTERVAL, 4'hF, 32'h0002_0100};
    24: refused_entry = {`CPO_REG_WATERMARK, 4'hF, 32'd24};
    25: refused_entry = {`CPO_REG_WATERMARK, 4'hF, 32'd101};
    26: refused_entry = {`CPO_REG_RETRY_LIMIT, 4'hF, 32'd8};
    27: refused_entry = {`CPO_REG_IMAGE_WORDS, 4'hF, 32'd63};
    28: refused_entry = {`CPO_REG_IMAGE_WORDS, 4'hF, 32'd513};
    29: refused_entry = {`CPO_REG_TIMEOUT, 4'hF, 32'h1010_1007};
    30: refused_entry = {`CPO_REG_TIMEOUT, 4'hF, 32'h1010_1510};
    31: refused_entry = {`CPO_REG_TIMEOUT, 4'hF, 32'h1007_1010};
    32: refused_entry = {`CPO_REG_TIMEOUT, 4'hF, 32'h1510_1010};
    33: refused_entry = {`CPO_REG_TIMEOUT, 4'hF, 32'h1010_1030};
    34: refused_entry = {`CPO_REG_IDLE, 4'hF, 32'd7};
    35: refused_entry = {`CPO_REG_IDLE, 4'hF, 32'd21};
    36: refused_entry = {`CPO_REG_MODE_REQ, 4'hF, 32'd2};
    37: refused_entry = {`CPO_REG_MODE_REQ, 4'hF, 32'd3};
    38: refused_entry = {`CPO_REG_MODE_REQ, 4'hF, 32'h101};
    39: refused_entry = {`CPO_REG_FAULT_CLEAR, 4'hF, 32'd1};
    default: refused_entry = {`CPO_REG_FAULT_CLEAR, 4'hF, 32'd2};
  endcase
endfunction

// Legal setting of a pair block, as {offset, value}
function automatic [39:0] legal_entry(input integer entry);
  case (entry)
    0: legal_entry = {`CPO_REG_SKEW, 32'd16};
    1: legal_entry = {`CPO_REG_SKEW, 32'd1};
    2: legal_entry = {`CPO_REG_INTERVAL, 32'd65536};
    3: legal_entry = {`CPO_REG_INTERVAL, 32'd256};
    4: legal_entry = {`CPO_REG_WATERMARK, 32'd25};
    5: legal_entry = {`CPO_REG_WATERMARK, 32'd100};
    6: legal_entry = {`CPO_REG_RETRY_LIMIT, 32'd0};
    7: legal_entry = {`CPO_REG_RETRY_LIMIT, 32'd7};
    8: legal_entry = {`CPO_REG_IMAGE_WORDS, 32'd64};
    9: legal_entry = {`CPO_REG_IMAGE_WORDS, 32'd512};
    10: legal_entry = {`CPO_REG_TIMEOUT, 32'h0808_0808};
    11: legal_entry = {`CPO_REG_TIMEOUT, 32'h1414_1414};
    12: legal_entry = {`CPO_REG_IDLE, 32'd8};
    13: legal_entry = {`CPO_REG_IDLE, 32'd20};
    14: legal_entry = {`CPO_REG_BOOT_LO, 32'hDEAD_BEE0};
    15: legal_entry = {`CPO_REG_BOOT_HI, 32'h0000_00A5};
    16: legal_entry = {`CPO_REG_PBOOT_LO, 32'h1357_9BD0};
    default: legal_entry = {`CPO_REG_PBOOT_HI, 32'hFFFF_FFFF};
  endcase
endfunction

// Reset values, identification and refused accesses
task automatic test_reset_regs;
  integer pair;
  integer entry;
  integer entries;
  reg [31:0] data;
  reg [31:0] first;
  reg [63:0] first_cycle;
  reg [39:0] setting;
  reg [43:0] refusal;
  begin
    repeat (2) @(posedge clk);
    note("checking outputs during reset and in the first cycle after it");
    check_reset_rules();
    note("checking identification and the common block");
    reg_expect(`CPO_REG_ID, `CPO_ID_VALUE, 32'hFFFF_FFFF);
    reg_expect(`CPO_REG_VERSION, `CPO_VERSION_VALUE, 32'hFFFF_FFFF);
    reg_read(`CPO_REG_CYCLE, first);
    first_cycle = apb_cycle;
    if (first != first_cycle[31:0]) begin
      $display("[%0d] CYCLE read 0x%08h in cycle %0d", cycle, first, first_cycle);
      tb_error("CYCLE does not read the number of its access cycle");
    end
    reg_read(`CPO_REG_CYCLE, data);
    if (data - first != apb_cycle - first_cycle) tb_error("CYCLE does not count every cycle");
    reg_expect(`CPO_REG_FAULT_SUMMARY, 32'h0000_0004, 32'hFFFF_FFFF);

    // The table sizes live in variables, so that the loops stay loops in the compiled model
    note("checking the reset values of both pair blocks");
    entries = 27;
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        setting = reset_entry(entry);
        reg_expect(pair_reg(pair, setting[39:32]), setting[31:0], 32'hFFFF_FFFF);
      end

    note("checking unmapped reads");
    reg_unmapped(12'h010);
    reg_unmapped(12'h0FC);
    reg_unmapped(pair_reg(0, 8'h34));
    reg_unmapped(pair_reg(1, 8'h7C));
    reg_unmapped(12'h300);
    reg_unmapped(12'hFFC);

    note("checking refused writes to the common block");
    reg_refused(12'h010, 32'h1234_5678, 4'hF);
    reg_refused(12'h300, 32'h1234_5678, 4'hF);
    reg_refused(`CPO_REG_ID, 32'd0, 4'hF);
    reg_refused(`CPO_REG_VERSION, 32'd0, 4'hF);
    reg_refused(`CPO_REG_CYCLE, 32'd0, 4'hF);
    reg_refused(`CPO_REG_FAULT_SUMMARY, 32'hF, 4'hF);

    note("checking refused writes to the pair blocks: read-only, strobes, ranges and stray bits");
    entries = 41;
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        refusal = refused_entry(entry);
        reg_refused(pair_reg(pair, refusal[43:36]), refusal[31:0], refusal[35:32]);
      end

    note("checking that legal settings read back");
    entries = 18;
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        setting = legal_entry(entry);
        reg_write(pair_reg(pair, setting[39:32]), setting[31:0]);
        reg_expect(pair_reg(pair, setting[39:32]), setting[31:0], 32'hFFFF_FFFF);
      end

    note("a request for the current mode completes at once");
    request_mode(0, `CPO_MODE_SPLIT);
    repeat (8) @(posedge clk);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    for (pair = 0; pair < 2; pair = pair + 1) begin
      expect_counters(pair, 0, 0, 0);
      reg_expect(pair_reg(pair, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
      expect_no_fault(pair);
    end
  end
endtask

// Both pairs in split mode with traffic
task automatic test_split_traffic;
  integer core;
  begin
    for (core = 0; core < 4; core = core + 1)
      core_program(core, 10'd110, 10'd40, 10'd110, 10'd30, 10'd6, 10'd6);
    run_cycles(30000);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
  end
endtask

// Entry, lock and exit on each pair while the other pair runs split
task automatic test_lock_entry_exit;
  reg [31:0] data;
  begin
    setup_boot(0);
    setup_boot(1);
    run_cycles(2000);
    enter_lock(0, 3, 128, 2048);
    run_cycles(12000);
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), data);
    if (data == 32'd0) tb_error("no checkpoint committed in 12000 cycles of lock");
    reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    exit_lock(0);
    expect_counters(0, 1, 1, 0);
    reg_expect(pair_reg(0, `CPO_REG_MISMATCH_TIME), 32'd0, 32'hFFFF_FFFF);
    run_cycles(2000);
    enter_lock(1, 5, 256, 1024);
    run_cycles(12000);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    exit_lock(1);
    expect_counters(1, 1, 1, 0);
    expect_no_fault(0);
    expect_no_fault(1);
  end
endtask

// Both pairs locked at one skew
task automatic test_lock_skew(input integer skew);
  reg [31:0] data;
  integer pair;
  begin
    setup_boot(0);
    setup_boot(1);
    core_program(2, 10'd110, 10'd40, 10'd110, 10'd30, 10'd4, 10'd4);
    core_program(3, 10'd110, 10'd40, 10'd110, 10'd30, 10'd4, 10'd4);
    enter_lock(0, skew, 64, 512);
    enter_lock(1, skew, 512, 2048);
    run_cycles(15000);
    for (pair = 0; pair < 2; pair = pair + 1) begin
      reg_expect(pair_reg(pair, `CPO_REG_STATUS), {30'd0, `CPO_MODE_LOCK}, 32'h0000_0003);
      reg_read(pair_reg(pair, `CPO_REG_CNT_CKPT), data);
      if (data < 32'd2) tb_error("fewer than two checkpoints in 15000 cycles of lock");
      reg_read(pair_reg(pair, `CPO_REG_CNT_SELFTEST), data);
      if (data == 32'd0) tb_error("the comparator made no self-test injection in lock");
      reg_expect(pair_reg(pair, `CPO_REG_MISMATCH_TIME), 32'd0, 32'hFFFF_FFFF);
      expect_counters(pair, 1, 0, 0);
      expect_no_fault(pair);
    end
  end
endtask

// A divergence on every compared output of the checker, at skews 1, 2 and 16
task automatic test_mismatch_lanes;
  integer skew_index;
  integer lane_index;
  integer skew;
  integer lanes_total;
  reg [4:0] kind;
  integer lane;
  integer latency;
  integer worst[0:10];
  reg [31:0] old_time;
  reg [31:0] flag_time;
  reg [31:0] lanes;
  reg [31:0] count;
  reg [31:0] status;
  reg [63:0] diverged;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    lanes_total = 11;
    for (lane_index = 0; lane_index < lanes_total; lane_index = lane_index + 1)
      worst[lane_index] = -1000;
    for (skew_index = 0; skew_index < 3; skew_index = skew_index + 1) begin
      skew = (skew_index == 0) ? 1 : (skew_index == 1) ? 2 : 16;
      enter_lock(0, skew, 64, 256);
      for (lane_index = 0; lane_index < lanes_total; lane_index = lane_index + 1) begin
        case (lane_index)
          0: kind = `TB_INJ_AW;
          1: kind = `TB_INJ_W;
          2: kind = `TB_INJ_AR;
          3: kind = `TB_INJ_AWVALID;
          4: kind = `TB_INJ_WVALID;
          5: kind = `TB_INJ_ARVALID;
          6: kind = `TB_INJ_BREADY;
          7: kind = `TB_INJ_RREADY;
          8: kind = `TB_INJ_DRAIN_ACK;
          9: kind = `TB_INJ_FLUSH_ACK;
          default: kind = `TB_INJ_RETIRE;
        endcase
        lane = lane_index;
        run_cycles(400);
        reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), old_time);
        reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
        $sformat(text, "skew %0d, diverging the checker on lane %0d", skew, lane);
        note(text);
        core_inject(1, kind, cycle + 64'd20, 10'd0, 6'd0, 1'b0);
        wait_injection(1, 40000);
        diverged = core_inj_cycle(1);
        wait_change(pair_reg(0, `CPO_REG_MISMATCH_TIME), old_time, 4000, flag_time);
        reg_read(pair_reg(0, `CPO_REG_MISMATCH_LANE), lanes);

        // The checker's cycle t + skew is the cycle it drove the differing output
        latency = flag_time - (diverged[31:0] - skew);
        $sformat(text, "primary cycle %0d, checker cycle %0d, flagged in cycle %0d, %0d cycles, limit %0d, lanes 0x%03h",
                 diverged - skew, diverged, flag_time, latency, skew + 3, lanes);
        note(text);
        if (latency - skew > worst[lane]) worst[lane] = latency - skew;
        if (flag_time > diverged[31:0] + 32'd3)
          tb_error("a mismatch was not flagged within skew + 3 cycles");
        if (flag_time < diverged[31:0])
          tb_error("a mismatch was flagged before the checker drove the differing output");
        if (!lanes[lane]) tb_error("MISMATCH_LANE does not name the diverged lane");
        core_disarm(1);

        // Every mismatch in lock must end in a rollback
        wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count, 20000, count);
        reg_read(pair_reg(0, `CPO_REG_STATUS), status);
        if (status[1:0] == `CPO_MODE_FAULT || fault_o == `CPO_FAULT_FATAL) begin
          tb_error("a mismatch ended in fault instead of a rollback");
          wait_mode(0, `CPO_MODE_FAULT, 20000);
          clear_fault(0);
          enter_lock(0, skew, 64, 256);
        end else begin
          wait_mode(0, `CPO_MODE_LOCK, 100000);
          note("rolled back and running in lock again");
        end
      end
      exit_lock(0);
    end
    for (lane_index = 0; lane_index < lanes_total; lane_index = lane_index + 1) begin
      $sformat(text, "lane %0d: worst flag latency skew + %0d cycles (limit skew + 3)", lane_index,
               worst[lane_index]);
      note(text);
    end
    enter_lock(0, 3, 64, 256);
    run_cycles(2000);
    expect_no_fault(0);
  end
endtask

// Entry and exit overhead beyond the cores' drain and flush
task automatic test_entry_exit_time(input integer words);
  integer iteration;
  integer samples;
  integer skew;
  reg busy;
  reg [63:0] request_cycle;
  reg [63:0] done_cycle;
  integer overhead;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    samples = 0;
    reg_write(pair_reg(0, `CPO_REG_INTERVAL), 32'd65536);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    for (iteration = 0; iteration < 6 && samples < 3; iteration = iteration + 1) begin
      skew = (iteration * 7) % 16 + 1;
      run_cycles(1500);
      reg_write(pair_reg(0, `CPO_REG_SKEW), skew);
      reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), words);
      ref_image_words(0, words);
      request_mode(0, `CPO_MODE_LOCK);
      request_cycle = apb_cycle;
      wait_mode(0, `CPO_MODE_LOCK, 200000);
      in_lock[0] = 1'b1;
      done_cycle = release_cycle[0];
      overhead = (done_cycle - request_cycle - 1) - waits_between(0, request_cycle, done_cycle);
      $sformat(text, "entry: request in cycle %0d, release in cycle %0d, waits %0d, overhead %0d, limit %0d",
               request_cycle, done_cycle, waits_between(0, request_cycle, done_cycle), overhead,
               2 * words + 64);
      note(text);
      if (done_cycle <= request_cycle) tb_error("no entry release was seen");
      if (overhead > 2 * words + 64) tb_error("entry took longer than 2N + 64 cycles beyond waits");
      run_cycles(3000);

      // A request that meets a checkpoint in progress is not taken in steady lock mode
      request_mode(0, `CPO_MODE_SPLIT);
      request_cycle = apb_cycle;
      busy = apb_rsp_drain[0];
      wait_mode(0, `CPO_MODE_SPLIT, 200000);
      in_lock[0] = 1'b0;
      done_cycle = both_release_cycle[0];
      overhead = (done_cycle - request_cycle - 1) - waits_between(0, request_cycle, done_cycle);
      $sformat(text, "exit: request in cycle %0d, release in cycle %0d, waits %0d, overhead %0d, limit %0d",
               request_cycle, done_cycle, waits_between(0, request_cycle, done_cycle), overhead,
               words + 64);
      note(text);
      if (done_cycle <= request_cycle) tb_error("no exit release was seen");
      if (busy) note("the exit request met a checkpoint in progress, not counted");
      else begin
        samples = samples + 1;
        if (overhead > words + 64) tb_error("exit took longer than N + 64 cycles beyond waits");
      end
    end
    if (samples == 0) tb_error("no exit request was taken in steady lock mode");
  end
endtask

// A request queued during entry, and one refused with the queue full
task automatic test_mode_queue;
  reg [31:0] status;
  reg [31:0] data;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd512);
    ref_image_words(0, 512);
    note("requesting lock, then split while the entry runs");
    request_mode(0, `CPO_MODE_LOCK);
    reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    if (status[1:0] != `CPO_MODE_SPLIT || status[8:4] < `CPO_PH_EN_DRAIN ||
        status[8:4] > `CPO_PH_EN_RELEASE || status[12])
      tb_error("STATUS does not show an entry in progress with an empty queue");
    request_mode(0, `CPO_MODE_SPLIT);
    reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    if (!status[12] || status[17:16] != `CPO_MODE_SPLIT)
      tb_error("STATUS does not show the queued split request");
    note("a third request must be refused");
    reg_refused(pair_reg(0, `CPO_REG_MODE_REQ), 32'd1, 4'hF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_MODE_REQ), 32'd0, 32'hFFFF_FFFF);
    wait_mode(0, `CPO_MODE_SPLIT, 200000);
    note("entry and the queued exit are done");
    expect_counters(0, 1, 1, 0);
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), data);
    if (data == 32'd0) tb_error("the exit committed no checkpoint");
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);
  end
endtask

// Interrupt levels that change around the release cycle
task automatic test_irq_release;
  integer step;
  integer skew;
  integer words;
  reg [63:0] raised;
  reg [63:0] verify_cycle;
  reg [63:0] release_at;
  reg [63:0] primary_expected;
  integer gap;
  reg [3:0] primary_level;
  reg [3:0] checker_level;
  integer exact_hits;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    skew = 5;
    words = 64;
    exact_hits = 0;
    gap = 0;

    note("split mode: a level reaches its core two cycles late");
    irq_seen_cycle[2] = 64'hFFFF_FFFF_FFFF_FFFF;
    irq_watch = 1'b1;
    @(posedge clk);
    irq_i[2*4] <= 1'b1;
    raised = cycle + 64'd1;
    repeat (8) @(posedge clk);
    if (irq_seen_cycle[2] != raised + 64'd2) tb_error("split-mode interrupt not delivered two cycles late");
    @(posedge clk);
    irq_i[2*4] <= 1'b0;
    run_cycles(200);

    for (step = 0; step < 10; step = step + 1) begin
      irq_seen_cycle[0] = 64'hFFFF_FFFF_FFFF_FFFF;
      irq_seen_cycle[1] = 64'hFFFF_FFFF_FFFF_FFFF;
      reg_write(pair_reg(0, `CPO_REG_SKEW), skew);
      reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), words);
      ref_image_words(0, words);
      request_mode(0, `CPO_MODE_LOCK);

      // Find the last word of the entry verify at the primary
      verify_cycle = 64'd0;
      while (verify_cycle == 64'd0) begin
        @(posedge clk);
        if (core_st_valid[0] && core_st_ready[0] && !core_st_write[0] &&
            core_st_addr[9:0] == words - 1)
          verify_cycle = cycle;
        if (fault_o == `CPO_FAULT_FATAL) fail("the entry faulted");
      end
      // Place the level around the release, once the first entry has shown how far it lies
      if (step > 0 && gap + step > 7) repeat (gap + step - 7) @(posedge clk);
      irq_i[0] <= 1'b1;
      raised = cycle + 64'd1;
      wait_mode(0, `CPO_MODE_LOCK, 100000);
      in_lock[0] = 1'b1;
      repeat (skew + 8) @(posedge clk);
      release_at = release_cycle[0];
      if (step == 0) gap = release_at - verify_cycle;
      primary_expected = (raised + 64'd2 > release_at) ? raised + 64'd2 : release_at;
      if (raised + 64'd2 == release_at) exact_hits = exact_hits + 1;
      $sformat(text, "level raised in cycle %0d, release %0d, primary saw it in %0d, checker in %0d",
               raised, release_at, irq_seen_cycle[0], irq_seen_cycle[1]);
      note(text);
      if (irq_seen_cycle[0] != primary_expected)
        tb_error("the primary did not get the level in the expected cycle");
      if (irq_seen_cycle[1] != primary_expected + skew)
        tb_error("the checker did not get the level skew cycles after the primary");
      primary_level = core_first_irq(0);
      checker_level = core_first_irq(1);
      if (raised + 64'd2 <= release_at &&
          (!primary_level[0] || !checker_level[0] || core_first_run(0) != release_at ||
           core_first_run(1) != release_at + skew))
        tb_error("a core did not see the level in its own first running cycle");
      run_cycles(1500);
      @(posedge clk);
      irq_i[0] <= 1'b0;
      run_cycles(500);
      reg_expect(pair_reg(0, `CPO_REG_MISMATCH_TIME), 32'd0, 32'hFFFF_FFFF);
      expect_no_fault(0);
      exit_lock(0);
    end
    $sformat(text, "%0d of 10 levels reached the synchronizer output in the release cycle",
             exact_hits);
    note(text);
    if (exact_hits == 0) tb_error("no level reached the synchronizer output in the release cycle");
    expect_counters(0, 10, 10, 0);
  end
endtask

// A drain or flush that never acknowledges
task automatic test_handshake_timeout(input drain);
  reg [63:0] began;
  reg [63:0] limit;
  integer elapsed;
  reg [31:0] retired_before;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), drain ? 32'h1010_1008 : 32'h1010_0810);
    limit = 64'd256;
    if (drain) core_hang(1, 1'b1, 1'b0);
    else core_hang(0, 1'b0, 1'b1);
    note(drain ? "requesting lock with a checker that never drains" :
         "requesting lock with a primary that never flushes");
    request_mode(0, `CPO_MODE_LOCK);
    wait_fault(20000);
    began = drain ? drain_rise_cycle[0] : flush_rise_cycle[0];
    elapsed = fault_cycle - began;
    $sformat(text, "phase began in cycle %0d, fault in cycle %0d, limit %0d", began, fault_cycle,
             limit);
    note(text);
    if (elapsed > limit + 4 || elapsed < limit - 2)
      tb_error("the timeout fault did not come 2^k to 2^k + 4 cycles after its phase began");
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE),
               {1'b1, 27'd0, drain ? `CPO_CAUSE_TMO_DRAIN : `CPO_CAUSE_TMO_FLUSH}, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_DETAIL),
               {27'd0, drain ? `CPO_PH_EN_DRAIN : `CPO_PH_EN_FLUSH}, 32'h0000_001F);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), {11'd0, 1'b1, 11'd0, `CPO_PH_FAULT, 2'd0,
                                               `CPO_MODE_FAULT}, 32'h0013_11F3);
    reg_expect(`CPO_REG_FAULT_SUMMARY, 32'h0000_0009, 32'hFFFF_FFFF);
    if (core_drain_req[1:0] != 2'b11) tb_error("the faulted pair does not hold both cores drained");

    note("the other pair keeps running");
    reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    retired_before = core_retired(2);
    run_cycles(500);
    if (core_retired(2) == retired_before) tb_error("the other pair stopped during the fault");

    note("a mode request in fault mode is refused");
    reg_refused(pair_reg(0, `CPO_REG_MODE_REQ), 32'd0, 4'hF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd1, 32'hFFFF_FFFF);

    note("clearing the fault");
    core_hang(0, 1'b0, 1'b0);
    core_hang(1, 1'b0, 1'b0);
    reg_write(pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1);
    repeat (2) @(posedge clk);
    if (apb_rsp_fault !== `CPO_FAULT_FATAL)
      tb_error("fault_o cleared before the cycle after the clear write");
    if (fault_ok_cycle != apb_cycle + 64'd1)
      tb_error("fault_o did not return to 01 in the cycle after the clear write");
    wait_mode(0, `CPO_MODE_SPLIT, 100000);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
    reg_expect(`CPO_REG_FAULT_SUMMARY, 32'h0000_0004, 32'hFFFF_FFFF);
    run_cycles(3000);
  end
endtask

// Reset in mid-traffic, with transfers offered in the first cycle after it
task automatic test_reset_traffic;
  reg [31:0] data;
  begin
    setup_boot(0);
    enter_lock(0, 4, 64, 1024);
    run_cycles(3000);
    note("reset with pair 0 locked and pair 1 split, both under traffic");
    apply_reset(3, 1'b1);
    in_lock = 2'b00;
    wait (!apb_cmd_valid);
    if (apb_cycle != 64'd1 || apb_rsp_err !== 1'b0 || apb_rsp_rdata !== `CPO_ID_VALUE)
      tb_error("an APB read started in the first cycle after reset failed");
    repeat (4) @(posedge clk);
    check_early_offers(4'b0101);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ENTRY), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_SKEW), 32'd2, 32'hFFFF_FFFF);
    reg_read(`CPO_REG_CYCLE, data);
    if (data != apb_cycle[31:0]) tb_error("CYCLE does not read the number of its access cycle");
    check_reset_rules();
    run_cycles(3000);
    note("reset with both pairs split under traffic, then a write and offers on all cores in cycle 0");
    apply_reset_write(2, 4'b1111, pair_reg(1, `CPO_REG_SKEW), 32'd9);
    wait (!apb_cmd_valid);
    if (apb_cycle != 64'd1 || apb_rsp_err !== 1'b0)
      tb_error("an APB write started in the first cycle after reset failed");
    repeat (4) @(posedge clk);
    check_early_offers(4'b1111);
    reg_expect(pair_reg(1, `CPO_REG_SKEW), 32'd9, 32'hFFFF_FFFF);
    check_reset_rules();
    run_cycles(2000);
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd512);
    ref_image_words(0, 512);
    note("reset in the middle of an entry on pair 0");
    request_mode(0, `CPO_MODE_LOCK);
    while (core_flush_req[0] !== 1'b1) @(posedge clk);
    apply_reset_write(3, 4'b1111, pair_reg(0, `CPO_REG_MODE_REQ), 32'd0);
    wait (!apb_cmd_valid);
    if (apb_cycle != 64'd1 || apb_rsp_err !== 1'b0)
      tb_error("an APB write started in the first cycle after reset failed");
    repeat (4) @(posedge clk);
    check_early_offers(4'b1111);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ENTRY), 32'd0, 32'hFFFF_FFFF);
    check_reset_rules();
    run_cycles(2000);
    setup_boot(0);
    enter_lock(0, 2, 64, 1024);
    run_cycles(4000);
    check_device_pops = 1'b0;
  end
endtask

// Cores and memory start from seeded random contents
task automatic test_random_state;
  begin
    setup_boot(0);
    setup_boot(1);
    run_cycles(5000);
    enter_lock(0, 7, 512, 4096);
    enter_lock(1, 2, 64, 2048);
    run_cycles(8000);
    exit_lock(0);
    exit_lock(1);
    run_cycles(3000);
    expect_no_fault(0);
    expect_no_fault(1);
  end
endtask

// A transient state fault on the checker, recovered by rollback
task automatic test_rollback_recover;
  reg [31:0] data;
  begin
    setup_boot(0);
    enter_lock(0, 3, 64, 4096);
    run_cycles(2000);
    note("flipping a state word of the checker");
    core_inject(1, `TB_INJ_STATE, cycle + 64'd100, 10'd20, 6'd5, 1'b0);
    wait_injection(1, 10000);
    wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd0, 60000, data);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    note("rolled back, running on in lock");
    run_cycles(6000);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd1, 32'hFFFF_FFFF);
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), data);
    if (data == 32'd0) tb_error("no checkpoint committed after the rollback");
    expect_no_fault(0);
  end
endtask

// Rollback restart time beyond the cores' flush
task automatic test_rollback_budget(input integer words);
  integer iteration;
  reg [31:0] count;
  reg [31:0] flag_time;
  reg [63:0] done_cycle;
  integer overhead;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    enter_lock(0, 6, words, 65536);
    for (iteration = 0; iteration < 3; iteration = iteration + 1) begin
      run_cycles(1500);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd3, 1'b0);
      wait_injection(1, 10000);
      wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count, 20000, count);
      wait_mode(0, `CPO_MODE_LOCK, 100000);
      reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), flag_time);
      done_cycle = release_after(0, {32'd0, flag_time});
      overhead = (done_cycle - flag_time) - waits_between(0, flag_time, done_cycle);
      $sformat(text, "mismatch in cycle %0d, release in cycle %0d, waits %0d, overhead %0d, limit %0d",
               flag_time, done_cycle, waits_between(0, flag_time, done_cycle), overhead, words + 64);
      note(text);
      if (overhead > words + 64) tb_error("rollback took longer than N + 64 cycles beyond waits");
    end
    expect_no_fault(0);
  end
endtask

// A permanent checker fault exhausts the retry limit
task automatic test_retry_limit(input integer limit);
  integer restored;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), limit);
    enter_lock(0, 2, 64, 4096);
    run_cycles(1000);
    restores[0] = 0;
    note("corrupting every retire beat of the checker");
    core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd1, 1'b1);
    wait_fault(200000);
    restored = restores[0];
    $sformat(text, "fault after %0d restores", restored);
    note(text);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_RETRY_LIMIT},
               32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_DETAIL), 32'd0, 32'h8000_0000);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), limit + 1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_MISMATCH_LANE), 32'd1 << `CPO_LANE_RETIRE,
               32'd1 << `CPO_LANE_RETIRE);
    if (restored != limit) tb_error("the number of restores differs from the retry limit");
    core_disarm(1);
    clear_fault(0);
    run_cycles(2000);
  end
endtask

// Device reads and writes in lock, across checkpoints and optionally a rollback
task automatic test_device_checkpoint(input rollback);
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd110, 10'd30, 10'd12, 10'd8);
    core_program(1, 10'd110, 10'd40, 10'd110, 10'd30, 10'd12, 10'd8);
    run_cycles(2000);
    enter_lock(0, 4, 64, 1024);
    run_cycles(12000);
    if (rollback) begin
      note("diverging the checker to replay the device reads");
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd9, 1'b0);
      wait_injection(1, 10000);
      wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd0, 20000, data);
      wait_mode(0, `CPO_MODE_LOCK, 100000);
    end
    run_cycles(8000);
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), data);
    if (data < 32'd4) tb_error("device accesses forced too few checkpoints");
    $sformat(text, "%0d device reads were answered after a release that followed their request",
             pair_slot[0].ref_model.device_reads_across);
    note(text);
    if (pair_slot[0].ref_model.device_reads_across == 0)
      tb_error("no device read was held across a checkpoint");
    expect_no_fault(0);
  end
endtask

// Error responses from the fabric
task automatic test_write_error;
  reg [63:0] start;
  begin
    setup_boot(0);
    note("an error response in split mode goes to its core");
    fabric_error_at(1, 40);
    start = cycle;
    while (fabric_errors_sent(1) == 0) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("the fabric never answered with an error");
    end
    run_cycles(300);
    if (core_b_errors(2) + core_b_errors(3) != 1) tb_error("the SLVERR did not reach its core");
    expect_no_fault(1);
    note("an error response to a drained line is fatal");
    enter_lock(0, 2, 64, 1024);
    fabric_error_at(0, 30);
    wait_fault(40000);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_WRITE_ERROR},
               32'hFFFF_FFFF);
    clear_fault(0);
    run_cycles(2000);
  end
endtask

// A comparator whose self-test injection is lost must fault. This test runs only on a copy
// of the design with a planted fault (dv/faults), because the real comparator never misses.
task automatic test_selftest_miss;
  reg [31:0] count;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_SKEW), 2);
    reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 64);
    ref_image_words(0, 64);
    note("entering lock and waiting for the self-test to report its own miss");
    request_mode(0, `CPO_MODE_LOCK);
    wait_fault(200000);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_SELFTEST},
               32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_DETAIL), 32'd6, 32'h0000_001F);
    reg_read(pair_reg(0, `CPO_REG_CNT_SELFTEST), count);
    if (count == 32'd0) tb_error("the fault came before any injection was counted");
    reg_expect(pair_reg(1, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(`CPO_REG_FAULT_SUMMARY, {28'd0, `CPO_FAULT_FATAL, 2'b01}, 32'h0000_000F);
    clear_fault(0);
    run_cycles(2000);
    expect_no_fault(1);
  end
endtask

`include "tb_tests_epoch.svh"
`include "tb_tests_log.svh"
`include "tb_tests_review.svh"
`include "tb_tests_extra.svh"
`include "tb_tests_cover.svh"
`include "tb_tests_rules.svh"
`include "tb_tests_device.svh"
`include "tb_tests_faultpath.svh"
`include "tb_tests_faultread.svh"
`include "tb_tests_offline.svh"
`include "tb_tests_bootbusy.svh"
`include "tb_tests_mends.svh"

task automatic run_base_test(output reg found);
  integer argument;
  begin
    // Each test task has one call site, which keeps the compiled testbench small
    found = 1'b1;
    argument = 0;
    if (test_name == "lock_skew1") argument = 1;
    else if (test_name == "lock_skew2") argument = 2;
    else if (test_name == "lock_skew16") argument = 16;
    else if (test_name == "entry_exit_time_64" || test_name == "rollback_budget_64") argument = 64;
    else if (test_name == "entry_exit_time_512" || test_name == "rollback_budget_512")
      argument = 512;
    else if (test_name == "retry_limit_7") argument = 7;
    else if (test_name == "drain_timeout" || test_name == "device_replay") argument = 1;

    if (test_name == "reset_regs") test_reset_regs();
    else if (test_name == "split_traffic") test_split_traffic();
    else if (test_name == "lock_entry_exit") test_lock_entry_exit();
    else if (test_name == "lock_skew1" || test_name == "lock_skew2" || test_name == "lock_skew16")
      test_lock_skew(argument);
    else if (test_name == "mismatch_lanes") test_mismatch_lanes();
    else if (test_name == "entry_exit_time_64" || test_name == "entry_exit_time_512")
      test_entry_exit_time(argument);
    else if (test_name == "mode_queue") test_mode_queue();
    else if (test_name == "irq_release") test_irq_release();
    else if (test_name == "drain_timeout" || test_name == "flush_timeout")
      test_handshake_timeout(argument);
    else if (test_name == "reset_traffic") test_reset_traffic();
    else if (test_name == "random_state") test_random_state();
    else if (test_name == "rollback_recover") test_rollback_recover();
    else if (test_name == "rollback_budget_64" || test_name == "rollback_budget_512")
      test_rollback_budget(argument);
    else if (test_name == "retry_limit_0" || test_name == "retry_limit_7")
      test_retry_limit(argument);
    else if (test_name == "device_checkpoint" || test_name == "device_replay")
      test_device_checkpoint(argument);
    else if (test_name == "write_error") test_write_error();
    else if (test_name == "selftest_miss") test_selftest_miss();
    else found = 1'b0;
  end
endtask
