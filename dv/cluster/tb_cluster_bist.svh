// BIST controller helpers of the cluster testbench

// Results and identification, as the BIST specification numbers them
localparam [3:0] RES_NONE = 4'd0;
localparam [3:0] RES_PASS = 4'd1;
localparam [3:0] RES_SIG_FAIL = 4'd2;
localparam [3:0] RES_CHAIN_FAIL = 4'd3;
localparam [3:0] RES_DENIED = 4'd4;
localparam [31:0] BIST_ID = 32'h4350_4F42;
localparam [31:0] DCLS_ID = 32'h4350_4F01;
localparam [1:0] MODE_PRPG = 2'd0;
localparam [1:0] MODE_DET = 2'd1;
localparam [1:0] MODE_CHAIN = 2'd2;
localparam BIST_PIPE = 2;
localparam BIST_EXIT_RESETS = 32;

// One transfer on the BIST controller's APB port
task automatic bist_command(input write, input [11:0] addr, input [31:0] wdata, input [3:0] strb,
                            input [1:0] check, input compare, input [31:0] expected,
                            input [31:0] mask);
  begin
    while (bist_cmd_valid === 1'b1) @(negedge clk);
    bist_cmd_write = write;
    bist_cmd_addr = addr;
    bist_cmd_wdata = wdata;
    bist_cmd_strb = strb;
    bist_cmd_check = check;
    bist_cmd_compare = compare;
    bist_cmd_expect = expected;
    bist_cmd_mask = mask;
    bist_cmd_valid = 1'b1;
    wait (!bist_cmd_valid);
  end
endtask

task automatic bist_write(input [11:0] addr, input [31:0] data);
  bist_command(1'b1, addr, data, 4'hF, `TB_APB_OKAY, 1'b0, 32'd0, 32'd0);
endtask

task automatic bist_read(input [11:0] addr, output [31:0] data);
  begin
    bist_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_OKAY, 1'b0, 32'd0, 32'd0);
    data = bist_rsp_rdata;
  end
endtask

task automatic bist_expect(input [11:0] addr, input [31:0] value, input [31:0] mask);
  bist_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_OKAY, 1'b1, value, mask);
endtask

// Settings of a short test, and good scan models of 16 flops a chain
task automatic bist_defaults;
  integer core;
  begin
    b_core = 2'd1;
    b_mode = MODE_PRPG;
    b_chain_first = 1'b1;
    b_pulses = 2'd1;
    b_settle = 4'd2;
    b_divider = 5'd1;
    b_init = 4'd0;
    b_length = 17'd16;
    b_patterns = 25'd4;
    b_seed = mix64(seed ^ 64'h5EED) | 64'd1;
    b_mask = 64'd0;
    b_base = {mix64(seed ^ 64'hBA5E) >> 24, 4'd0};
    b_expect = 64'd0;
    b_offline_log = 5'd16;
    b_fetch_log = 5'd16;
    for (core = 0; core < 4; core = core + 1) begin
      scan_lengths[core] = {64{13'd16}};
      scan_clear_faults(core);
    end
    patterns.latency_mode = `TB_LAT_RANDOM;
    patterns.latency_min = 4;
    patterns.latency_max = 40;
    patterns.gap_percent = 10;
    patterns.arready_percent = 80;
    patterns.error_enable = 1'b0;
  end
endtask

task automatic scan_clear_faults(input integer core);
  begin
    scan_fault_kind[core] = 6'd0;
    scan_fault_chain[core] = 12'd0;
    scan_fault_flop[core] = '0;
    scan_fault_value[core] = 2'b00;
  end
endtask

task automatic scan_fault(input integer core, input [2:0] kind, input integer chain,
                          input integer flop, input value);
  begin
    scan_fault_kind[core][2:0] = kind;
    scan_fault_chain[core][5:0] = chain;
    scan_fault_flop[core][`TB_DEPTH_W-1:0] = flop;
    scan_fault_value[core][0] = value;
  end
endtask

// Ask the BIST reference model for the test of the current settings. Its inputs are ports,
// so the request waits a moment for a changed setting to reach them.
task automatic bist_reference;
  begin
    #1;
    bist_ref_request = 1'b1;
    wait (bist_ref_done === 1'b1);
    bist_ref_request = 1'b0;
    wait (bist_ref_done === 1'b0);
  end
endtask

// Signature of the same settings on the core with its scan faults taken out
task automatic bist_good_signature(output [63:0] signature);
  reg [5:0] kinds;
  begin
    kinds = scan_fault_kind[b_core];
    scan_fault_kind[b_core] = 6'd0;
    bist_reference();
    signature = bist_ref_signature;
    scan_fault_kind[b_core] = kinds;
  end
endtask

task automatic bist_program;
  begin
    bist_write(`CPO_BIST_REG_CORE, {30'd0, b_core});
    bist_write(`CPO_BIST_REG_MODE, {27'd0, b_chain_first, 2'd0, b_mode});
    bist_write(`CPO_BIST_REG_CAPTURE, {11'd0, b_divider, 4'd0, b_settle, 6'd0, b_pulses});
    bist_write(`CPO_BIST_REG_INIT, {28'd0, b_init});
    bist_write(`CPO_BIST_REG_LENGTH, {15'd0, b_length});
    bist_write(`CPO_BIST_REG_PATTERNS, {7'd0, b_patterns});
    bist_write(`CPO_BIST_REG_SEED_LO, b_seed[31:0]);
    bist_write(`CPO_BIST_REG_SEED_HI, b_seed[63:32]);
    bist_write(`CPO_BIST_REG_MASK_LO, b_mask[31:0]);
    bist_write(`CPO_BIST_REG_MASK_HI, b_mask[63:32]);
    bist_write(`CPO_BIST_REG_BASE_LO, b_base[31:0]);
    bist_write(`CPO_BIST_REG_BASE_HI, {24'd0, b_base[39:32]});
    bist_write(`CPO_BIST_REG_EXPECT_LO, b_expect[31:0]);
    bist_write(`CPO_BIST_REG_EXPECT_HI, b_expect[63:32]);
    bist_write(`CPO_BIST_REG_TIMEOUT, {19'd0, b_fetch_log, 3'd0, b_offline_log});
  end
endtask

// State of the running test
reg [3:0] bist_want;
integer bist_tests_ended;
integer bist_shifts_before;
integer bist_captures_before;
integer bist_resets_before;
integer bist_partner_beats;
integer bist_partner_retired;

initial bist_tests_ended = 0;

function automatic integer scan_shifts(input integer core);
  case (core)
    0: scan_shifts = core_slot[0].scan.shift_pulses;
    1: scan_shifts = core_slot[1].scan.shift_pulses;
    2: scan_shifts = core_slot[2].scan.shift_pulses;
    default: scan_shifts = core_slot[3].scan.shift_pulses;
  endcase
endfunction

function automatic integer scan_captures(input integer core);
  case (core)
    0: scan_captures = core_slot[0].scan.capture_pulses;
    1: scan_captures = core_slot[1].scan.capture_pulses;
    2: scan_captures = core_slot[2].scan.capture_pulses;
    default: scan_captures = core_slot[3].scan.capture_pulses;
  endcase
endfunction

function automatic integer scan_resets(input integer core);
  case (core)
    0: scan_resets = core_slot[0].scan.reset_pulses;
    1: scan_resets = core_slot[1].scan.reset_pulses;
    2: scan_resets = core_slot[2].scan.reset_pulses;
    default: scan_resets = core_slot[3].scan.reset_pulses;
  endcase
endfunction

// Compute the expectation and program the controller
task automatic bist_prepare(input integer core, input [3:0] result);
  reg [63:0] good;
  begin
    b_core = core;
    bist_want = result;
    if (result == RES_SIG_FAIL) bist_good_signature(good);
    bist_reference();
    if (result == RES_SIG_FAIL) begin
      b_expect = good;
      if (good == bist_ref_signature)
        tb_error("the injected scan fault does not change the reference signature");
    end else b_expect = bist_ref_signature;
    if (result == RES_CHAIN_FAIL && !bist_ref_chain_failed)
      tb_error("the reference model passes the chain test where the test expects a failure");
    if (result != RES_CHAIN_FAIL && bist_ref_chain_failed)
      tb_error("the reference model fails the chain test where the test expects otherwise");
    bist_program();
  end
endtask

// Write START and note what the test should leave unchanged
task automatic bist_go;
  integer core;
  reg [8*128-1:0] text;
  begin
    core = b_core;
    patterns.new_stream(b_base, (b_mode == MODE_DET) ? bist_ref_beats : 36'd0);
    bist_shifts_before = scan_shifts(core);
    bist_captures_before = scan_captures(core);
    bist_resets_before = scan_resets(core);
    bist_partner_beats = r_beats[core^1];
    bist_partner_retired = core_retired(core ^ 1);
    gap_start(core ^ 1);
    $sformat(text, "BIST test of core %0d started, mode %0d, %0d patterns of %0d flops, signature %h expected",
             core, b_mode, b_patterns, b_length, bist_ref_signature);
    bist_write(`CPO_BIST_REG_CTRL, 32'd1);
    note(text);
  end
endtask

task automatic bist_start(input integer core, input [3:0] result);
  begin
    bist_prepare(core, result);
    bist_go();
  end
endtask

task automatic bist_wait_end(input integer limit);
  reg [63:0] start;
  begin
    start = cycle;
    while (bist_irq !== 1'b1) begin
      @(negedge clk);
      if (cycle - start > limit) fail("the BIST test did not end in time");
    end
    bist_tests_ended = bist_tests_ended + 1;
  end
endtask

// Check every outcome of the test that just ended, then clear its interrupt and fault
task automatic bist_check;
  reg [31:0] status;
  reg [63:0] signature;
  reg faulting;
  reg entered;
  reg patterns_run;
  integer shifts;
  integer captures;
  integer core;
  reg [8*128-1:0] text;
  begin
    core = b_core;
    faulting = bist_want == RES_SIG_FAIL || bist_want == RES_CHAIN_FAIL;
    entered = bist_want != RES_DENIED;
    patterns_run = entered && bist_want != RES_CHAIN_FAIL && b_mode != MODE_CHAIN;
    bist_read(`CPO_BIST_REG_STATUS, status);
    $sformat(text, "BIST test of core %0d ended with result %0d, expected %0d", core, status[11:8],
             bist_want);
    note(text);
    if (status[11:8] !== bist_want) tb_error("the BIST test ended with the wrong result");
    if (status[0] !== 1'b0 || status[1] !== 1'b0 || status[7:4] !== 4'd0)
      tb_error("BUSY, PENDING or a step shown after the end");
    bist_expect(`CPO_BIST_REG_IRQ_STATUS, 32'd1, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_FAULT_STATUS, {31'd0, faulting}, 32'hFFFF_FFFF);
    if (bist_fault !== (faulting ? 2'b10 : 2'b01)) tb_error("the BIST fault_o differs from its result");
    bist_expect(`CPO_BIST_REG_TEST_COUNT, bist_tests_ended, 32'hFFFF_FFFF);
    signature = patterns_run ? bist_ref_signature : 64'd0;
    bist_expect(`CPO_BIST_REG_SIG_LO, signature[31:0], 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_SIG_HI, signature[63:32], 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_PATTERNS_DONE, patterns_run ? b_patterns : 32'd0, 32'hFFFF_FFFF);
    bist_expect(`CPO_BIST_REG_FAIL_CHAIN,
                entered ? {17'd0, bist_ref_fail_count, 2'd0, bist_ref_fail_first} : 32'd0,
                32'hFFFF_FFFF);

    // Pulses that the scan model of the core took
    shifts = 0;
    captures = 0;
    if (entered && (b_chain_first || b_mode == MODE_CHAIN)) shifts = 2 * b_length + BIST_PIPE;
    if (patterns_run) begin
      shifts = shifts + (b_patterns + 1) * (b_length + BIST_PIPE);
      captures = b_patterns * b_pulses;
    end
    $sformat(text, "core %0d took %0d shift, %0d capture and %0d reset pulses", core,
             scan_shifts(core) - bist_shifts_before, scan_captures(core) - bist_captures_before,
             scan_resets(core) - bist_resets_before);
    note(text);
    if (scan_shifts(core) - bist_shifts_before != shifts ||
        scan_captures(core) - bist_captures_before != captures)
      tb_error("the core under test took the wrong number of shift or capture pulses");
    if (scan_resets(core) - bist_resets_before != (entered ? BIST_EXIT_RESETS : 0))
      tb_error("the core under test took the wrong number of reset pulses");

    // The partner ran its program through Chirripo-DCLS meanwhile
    $sformat(text, "partner core %0d took %0d R beats and retired %0d instructions, longest R gap %0d cycles",
             core ^ 1, r_beats[core^1] - bist_partner_beats,
             core_retired(core ^ 1) - bist_partner_retired, r_gap_max[core^1]);
    note(text);
    r_gap_on[core^1] = 1'b0;
    if (entered && (r_beats[core^1] == bist_partner_beats ||
                    core_retired(core ^ 1) == bist_partner_retired))
      tb_error("the partner did not run while its core was under test");

    // Clear the interrupt and the fault
    bist_write(`CPO_BIST_REG_IRQ_STATUS, 32'd1);
    if (faulting) bist_write(`CPO_BIST_REG_FAULT_STATUS, 32'd1);
    @(negedge clk);
    if (bist_irq !== 1'b0 || bist_fault !== 2'b01) tb_error("the BIST irq_o or fault_o did not clear");
  end
endtask

// One whole test of a core, its restart included
task automatic bist_run(input integer core, input [3:0] result);
  begin
    bist_start(core, result);
    bist_wait_end(400000);
    bist_check();
    if (result != RES_DENIED) expect_restart(core, 4000);
  end
endtask
