// Test helpers

reg use_ref_expect;
reg check_timing;
reg [63:0] ref_good_signature;
integer start_shifts;
integer start_captures;
integer start_resets;
integer end_limit;

// Figures of the last test
integer fig_pattern_time;
integer fig_formula;
integer fig_budget;

task automatic defaults;
  integer core;
  begin
    s_core = 2'd0;
    s_mode = `CPO_BIST_MODE_PRPG;
    s_chain_first = 1'b1;
    s_pulses = 2'd1;
    s_settle = 4'd2;
    s_divider = 5'd1;
    s_init = 4'd0;
    s_length = 17'd16;
    s_patterns = 25'd4;
    s_seed = next_random() | 64'd1;
    s_mask = 64'd0;
    s_base = {next_random() >> 24, 4'd0};
    s_expect = 64'd0;
    s_offline_log = 5'd16;
    s_fetch_log = 5'd16;
    for (core = 0; core < 4; core = core + 1) begin
      core_lengths[core] = {64{13'd16}};
      clear_faults(core);
      offline.answer[core] = `TB_ANSWER_ACK;
      offline.answer_delay[core] = 6 + core;
      offline.release_delay[core] = 2;
    end
    mem.latency_mode = `TB_LAT_FIXED;
    mem.first_latency = 12;
    mem.gap_percent = 0;
    mem.arready_percent = 100;
    mem.error_enable = 1'b0;
    use_ref_expect = 1'b1;
    check_timing = 1'b1;
    mon_active = 1'b0;
    end_limit = 400000;
  end
endtask

task automatic clear_faults(input integer core);
  begin
    fault_kind[core] = 6'd0;
    fault_chain[core] = 12'd0;
    fault_flop[core] = '0;
    fault_value[core] = 2'b00;
  end
endtask

task automatic set_fault(input integer core, input integer slot, input [2:0] kind,
                         input integer chain, input integer flop, input value);
  begin
    fault_kind[core][slot*3+:3] = kind;
    fault_chain[core][slot*6+:6] = chain;
    fault_flop[core][slot*`TB_DEPTH_W+:`TB_DEPTH_W] = flop;
    fault_value[core][slot] = value;
  end
endtask

task automatic set_length(input integer core, input integer chain, input integer length);
  core_lengths[core][chain*`TB_LEN_W+:`TB_LEN_W] = length;
endtask

task automatic set_all_lengths(input integer core, input integer length);
  integer chain;
  for (chain = 0; chain < 64; chain = chain + 1) set_length(core, chain, length);
endtask

// Hold reset for a few cycles and release it
task automatic boot;
  begin
    @(negedge clk);
    rst_n = 1'b0;
    mon_active = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    test_count = 32'd0;
    repeat (2) @(negedge clk);
  end
endtask

task automatic compute_ref;
  begin
    ref_request = 1'b1;
    wait (ref_done === 1'b1);
    ref_request = 1'b0;
    wait (ref_done === 1'b0);
  end
endtask

// Reference signature of the same settings on a core without faults
task automatic compute_good_signature;
  reg [5:0] kinds;
  begin
    kinds = fault_kind[s_core];
    fault_kind[s_core] = 6'd0;
    #0 compute_ref;
    ref_good_signature = ref_signature;
    fault_kind[s_core] = kinds;
    #0;
  end
endtask

task automatic program_settings;
  begin
    apb_write(`CPO_BIST_REG_CORE, {30'd0, s_core});
    apb_write(`CPO_BIST_REG_MODE, {27'd0, s_chain_first, 2'd0, s_mode});
    apb_write(`CPO_BIST_REG_CAPTURE, {11'd0, s_divider, 4'd0, s_settle, 6'd0, s_pulses});
    apb_write(`CPO_BIST_REG_INIT, {28'd0, s_init});
    apb_write(`CPO_BIST_REG_LENGTH, {15'd0, s_length});
    apb_write(`CPO_BIST_REG_PATTERNS, {7'd0, s_patterns});
    apb_write(`CPO_BIST_REG_SEED_LO, s_seed[31:0]);
    apb_write(`CPO_BIST_REG_SEED_HI, s_seed[63:32]);
    apb_write(`CPO_BIST_REG_MASK_LO, s_mask[31:0]);
    apb_write(`CPO_BIST_REG_MASK_HI, s_mask[63:32]);
    apb_write(`CPO_BIST_REG_BASE_LO, s_base[31:0]);
    apb_write(`CPO_BIST_REG_BASE_HI, {24'd0, s_base[39:32]});
    apb_write(`CPO_BIST_REG_EXPECT_LO, s_expect[31:0]);
    apb_write(`CPO_BIST_REG_EXPECT_HI, s_expect[63:32]);
    apb_write(`CPO_BIST_REG_TIMEOUT, {19'd0, s_fetch_log, 3'd0, s_offline_log});
  end
endtask

// Compute the expectation, program the block and start the test
task automatic prepare(input [3:0] result);
  begin
    compute_ref;
    if (use_ref_expect) s_expect = ref_signature;
    want_result = result;
    want_pending = 1'b0;
    want_entered = result != `CPO_BIST_RES_DENIED && result != `CPO_BIST_RES_OFFLINE_TMO;
    want_complete = result == `CPO_BIST_RES_PASS || result == `CPO_BIST_RES_SIG_FAIL ||
        result == `CPO_BIST_RES_CHAIN_FAIL;
    if (want_complete) begin
      if (ref_chain_failed && result != `CPO_BIST_RES_CHAIN_FAIL)
        tb_error("the reference model fails the chain test where the test expects otherwise");
      if (!ref_chain_failed && result == `CPO_BIST_RES_CHAIN_FAIL)
        tb_error("the reference model passes the chain test where the test expects a failure");
      if (result == `CPO_BIST_RES_SIG_FAIL && ref_signature == s_expect)
        tb_error("the reference signature equals EXPECT where the test expects a mismatch");
      if (result == `CPO_BIST_RES_PASS && ref_signature != s_expect &&
          s_mode != `CPO_BIST_MODE_CHAIN)
        tb_error("the reference signature differs from EXPECT where the test expects a pass");
    end
    program_settings;
  end
endtask

// Set the models and the monitor up for the test about to start
task automatic start_setup;
  begin
    if (mem.outstanding != 0) tb_error("a burst was still outstanding when a test started");
    mem.stream_base = s_base;
    mem.stream_beats = (s_mode == `CPO_BIST_MODE_DET) ?
        (s_patterns * (s_init + s_length + P) + 15) / 16 : 36'd0;
    mem.next_beat = 36'd0;
    mem.bursts = 0;
    mem.beats_sent = 0;
    mem.max_outstanding = 0;
    mem.error_sent = 1'b0;
    mem.ar_after_error = 0;
    offline.allowed = 4'd1 << s_core;
    start_shifts = shift_count(s_core);
    start_captures = capture_count(s_core);
    start_resets = reset_count(s_core);
    monitor_arm(want_complete);
  end
endtask

task automatic start_test;
  begin
    start_setup;
    apb_write(`CPO_BIST_REG_CTRL, 32'd1);
    mon_start = apb_cycle;
    note("test started");
  end
endtask

function automatic integer shift_count(input integer core);
  case (core)
    0: shift_count = core_slot[0].core.shift_pulses;
    1: shift_count = core_slot[1].core.shift_pulses;
    2: shift_count = core_slot[2].core.shift_pulses;
    default: shift_count = core_slot[3].core.shift_pulses;
  endcase
endfunction

function automatic integer capture_count(input integer core);
  case (core)
    0: capture_count = core_slot[0].core.capture_pulses;
    1: capture_count = core_slot[1].core.capture_pulses;
    2: capture_count = core_slot[2].core.capture_pulses;
    default: capture_count = core_slot[3].core.capture_pulses;
  endcase
endfunction

function automatic integer reset_count(input integer core);
  case (core)
    0: reset_count = core_slot[0].core.reset_pulses;
    1: reset_count = core_slot[1].core.reset_pulses;
    2: reset_count = core_slot[2].core.reset_pulses;
    default: reset_count = core_slot[3].core.reset_pulses;
  endcase
endfunction

// Wait for the end of the test, seen as irq_o rising
task automatic wait_end;
  integer waited;
  begin
    waited = 0;
    @(posedge clk);
    while (irq_o !== 1'b1) begin
      waited = waited + 1;
      if (waited > end_limit) fail("the test did not end in time");
      @(posedge clk);
    end
    @(negedge clk);
    note("test ended");
  end
endtask

task automatic expect_results;
  reg faulting;
  reg [31:0] status;
  begin
    faulting = want_result == `CPO_BIST_RES_SIG_FAIL || want_result == `CPO_BIST_RES_CHAIN_FAIL ||
        want_result == `CPO_BIST_RES_OFFLINE_TMO || fault_held;
    apb_read(`CPO_BIST_REG_STATUS, status);
    if (status[11:8] !== want_result) begin
      $display("[%0d] RESULT %0d, expected %0d", cycle, status[11:8], want_result);
      tb_error("wrong RESULT");
    end
    if (status[0] !== 1'b0 || status[7:4] !== 4'd0) tb_error("busy or a step shown after the end");
    if (status[1] !== want_pending) tb_error("STATUS.PENDING differs from the expected");
    apb_expect(`CPO_BIST_REG_IRQ_STATUS, 32'd1, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_FAULT_STATUS, {31'd0, faulting}, 32'hFFFF_FFFF);
    if (fault_held) note("the fault of an earlier test is still held");
    if (fault_o !== (faulting ? `CPO_BIST_FAULT_RAISED : `CPO_BIST_FAULT_OK))
      tb_error("fault_o differs from FAULT_STATUS");
    test_count = test_count + 1;
    apb_expect(`CPO_BIST_REG_TEST_COUNT, test_count, 32'hFFFF_FFFF);
    if (want_complete && want_result != `CPO_BIST_RES_CHAIN_FAIL) begin
      apb_expect(`CPO_BIST_REG_PATTERNS_DONE, s_mode == `CPO_BIST_MODE_CHAIN ? 0 : s_patterns,
                 32'hFFFF_FFFF);
      if (s_mode != `CPO_BIST_MODE_CHAIN) begin
        apb_expect(`CPO_BIST_REG_SIG_LO, ref_signature[31:0], 32'hFFFF_FFFF);
        apb_expect(`CPO_BIST_REG_SIG_HI, ref_signature[63:32], 32'hFFFF_FFFF);
      end
    end
    if (want_result == `CPO_BIST_RES_CHAIN_FAIL)
      apb_expect(`CPO_BIST_REG_PATTERNS_DONE, 32'd0, 32'hFFFF_FFFF);
    if (want_complete)
      apb_expect(`CPO_BIST_REG_FAIL_CHAIN, {17'd0, ref_fail_count, 2'd0, ref_fail_first},
                 32'hFFFF_FFFF);
    if (!want_entered) begin
      apb_expect(`CPO_BIST_REG_PATTERNS_DONE, 32'd0, 32'hFFFF_FFFF);
      apb_expect(`CPO_BIST_REG_FAIL_CHAIN, 32'd0, 32'hFFFF_FFFF);
    end
    if (!want_entered || want_result == `CPO_BIST_RES_CHAIN_FAIL) begin
      apb_expect(`CPO_BIST_REG_SIG_LO, 32'd0, 32'hFFFF_FFFF);
      apb_expect(`CPO_BIST_REG_SIG_HI, 32'd0, 32'hFFFF_FFFF);
    end
  end
endtask

// Pulses that the core under test took, and the figures of the waveform
task automatic expect_pulses;
  integer shifts;
  integer captures;
  begin
    shifts = 0;
    captures = 0;
    if (mon_chain) shifts = 2 * s_length + P;
    if (!ref_chain_failed && s_mode != `CPO_BIST_MODE_CHAIN) begin
      shifts = shifts + (s_patterns + 1) * (s_length + P);
      captures = s_patterns * s_pulses;
    end
    if (shift_count(s_core) - start_shifts != shifts) begin
      $display("shift pulses %0d, expected %0d", shift_count(s_core) - start_shifts, shifts);
      tb_error("the core took the wrong number of shift pulses");
    end
    if (capture_count(s_core) - start_captures != captures) begin
      $display("capture pulses %0d, expected %0d", capture_count(s_core) - start_captures,
               captures);
      tb_error("the core took the wrong number of capture pulses");
    end
  end
endtask

task automatic report_figures;
  reg [63:0] quiet;
  begin
    if (want_entered) begin
      $display("measured: exit reset %0d cycles with the clock running", mon_exit_resets);
      if (mon_last_strobe > mon_e0)
        $display("measured: X0 %0d cycles after the last strobe", mon_x0 - mon_last_strobe);
      if (want_complete && mon_x0 > mon_last_strobe + 1 + 4 &&
          want_result != `CPO_BIST_RES_CHAIN_FAIL)
        tb_error("EXIT started more than 4 cycles after the COMPARE cycle");
      if (want_result == `CPO_BIST_RES_CHAIN_FAIL && mon_x0 > mon_last_strobe + 3 + 4)
        tb_error("EXIT started more than 4 cycles after the chain check was final");
      if (mon_exit_resets != `CPO_BIST_RESET_CYCLES) tb_error("the exit reset is not 32 cycles");
      if (reset_count(s_core) - start_resets != `CPO_BIST_RESET_CYCLES)
        tb_error("the core did not take 32 reset pulses");
    end else if (reset_count(s_core) != start_resets) tb_error("a core reset without test mode");
    if (!want_pending) begin
      quiet = mon_answer_fall;
      if (mem.beats_sent != 0 && mem.last_r_cycle + 1 > quiet) quiet = mem.last_r_cycle + 1;
      $display("measured: busy fell %0d cycles after the answer fell and the reads ended",
               mon_irq_rise - quiet);
      if (mon_irq_rise < quiet || mon_irq_rise > quiet + 3)
        tb_error("busy did not fall within 3 cycles of the answer falling and the reads ending");
    end
    if (mem.outstanding != 0) tb_error("the test ended with a burst outstanding");
    if (mon_irq_rise <= mem.last_r_cycle && mem.beats_sent != 0)
      tb_error("the test ended before the last read beat");
    if (want_complete && mon_patterns != 0 && !ref_chain_failed) begin
      fig_formula = s_patterns * ((mon_init + s_length + P) * s_divider + 2 * s_settle + s_pulses);
      fig_budget = s_patterns * ((mon_init + s_length + P) * s_divider + 2 * s_settle + 4);
      fig_pattern_time = mon_pattern_end - mon_pattern_start + 1;
      $display("measured: pattern phase %0d cycles, formula %0d, budget %0d, stalls %0d, first-step wait %0d",
               fig_pattern_time, fig_formula, fig_budget, mon_stalls, mon_first_wait);
      if (fig_pattern_time != fig_formula + mon_stalls)
        tb_error("the pattern phase differs from the formula plus the stalls");
      if (mon_stalls == 0 && fig_pattern_time > fig_budget)
        tb_error("the pattern phase is over its budget");
      if (s_mode != `CPO_BIST_MODE_DET && mon_stalls != 0) tb_error("a step waited in PRPG mode");
      if (s_mode == `CPO_BIST_MODE_DET && mem.bursts != 0 && mem.next_beat != ref_beats)
        tb_error("the fetch did not read exactly the beats of the stream");
    end
    if (s_mode == `CPO_BIST_MODE_DET && mon_entered && mem.bursts != 0) begin
      $display("measured: first burst asked for %0d cycles after E0", mem.first_ar_cycle - mon_e0);
      if (mem.first_ar_cycle < mon_e0 || mem.first_ar_cycle > mon_e0 + 32)
        tb_error("the first burst was not asked for from E0 to E0 + 32");
    end
    if (mon_chain && want_complete)
      $display("measured: chain test started %0d cycles after the ENTER settle", mon_enter_gap);
  end
endtask

// Settings as the registers must read them back
task automatic expect_settings;
  begin
    apb_expect(`CPO_BIST_REG_CORE, {30'd0, s_core}, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_MODE, {27'd0, s_chain_first, 2'd0, s_mode}, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_CAPTURE, {11'd0, s_divider, 4'd0, s_settle, 6'd0, s_pulses},
               32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_INIT, {28'd0, s_init}, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_LENGTH, {15'd0, s_length}, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_PATTERNS, {7'd0, s_patterns}, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_SEED_LO, s_seed[31:0], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_SEED_HI, s_seed[63:32], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_MASK_LO, s_mask[31:0], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_MASK_HI, s_mask[63:32], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_BASE_LO, s_base[31:0], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_BASE_HI, {24'd0, s_base[39:32]}, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_EXPECT_LO, s_expect[31:0], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_EXPECT_HI, s_expect[63:32], 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_TIMEOUT, {19'd0, s_fetch_log, 3'd0, s_offline_log}, 32'hFFFF_FFFF);
  end
endtask

// Copy of the settings, to program the next test while one runs
reg [255:0] saved_settings[0:1];

task automatic save_settings;
  begin
    saved_settings[0] = {s_core, s_mode, s_chain_first, s_pulses, s_settle, s_divider, s_init,
                         s_length, s_patterns, s_offline_log, s_fetch_log};
    saved_settings[1] = {s_seed, s_mask, s_base, s_expect};
  end
endtask

task automatic restore_settings;
  begin
    {s_core, s_mode, s_chain_first, s_pulses, s_settle, s_divider, s_init, s_length, s_patterns,
     s_offline_log, s_fetch_log} = saved_settings[0];
    {s_seed, s_mask, s_base, s_expect} = saved_settings[1];
  end
endtask

// Clear the interrupt, and the fault unless the test keeps it to see it held
task automatic clear_status;
  begin
    apb_write(`CPO_BIST_REG_IRQ_STATUS, 32'd1);
    if (!keep_fault) apb_write(`CPO_BIST_REG_FAULT_STATUS, 32'd1);
    @(negedge clk);
    fault_held = keep_fault && fault_o == `CPO_BIST_FAULT_RAISED;
    if (irq_o !== 1'b0 || (!keep_fault && fault_o !== `CPO_BIST_FAULT_OK))
      tb_error("irq_o or fault_o not cleared");
    mon_active = 1'b0;
  end
endtask

task automatic finish_test;
  begin
    wait_end;
    expect_results;
    if (want_complete) expect_pulses;
    report_figures;
    clear_status;
  end
endtask

// One whole test with the expected result
task automatic run_test(input [3:0] result);
  begin
    prepare(result);
    start_test;
    finish_test;
  end
endtask

// A test with a fault that the settings must reveal: EXPECT is the good core's signature
task automatic run_fault_test(input [3:0] result);
  begin
    compute_good_signature;
    s_expect = ref_good_signature;
    use_ref_expect = 1'b0;
    run_test(result);
    use_ref_expect = 1'b1;
  end
endtask

// Run the long helpers in one process, so that each is compiled once
localparam SVC_RUN = 0;
localparam SVC_FAULT_RUN = 1;
localparam SVC_PREPARE = 2;
localparam SVC_START = 3;
localparam SVC_FINISH = 4;
localparam SVC_BOOT = 5;
localparam SVC_REF = 6;
localparam SVC_WAIT_END = 7;
localparam SVC_PROGRAM = 8;
localparam SVC_READBACK = 9;
localparam SVC_RESULTS = 10;
localparam SVC_CLEAR = 11;

reg svc_valid;
integer svc_op;
reg [3:0] svc_arg;

initial svc_valid = 1'b0;

task automatic svc(input integer op, input [3:0] arg);
  begin
    while (svc_valid === 1'b1) @(svc_valid);
    svc_op = op;
    svc_arg = arg;
    svc_valid = 1'b1;
    wait (svc_valid === 1'b0);
  end
endtask

always begin : helper_service
  wait (svc_valid === 1'b1);
  case (svc_op)
    SVC_RUN: run_test(svc_arg);
    SVC_FAULT_RUN: run_fault_test(svc_arg);
    SVC_PREPARE: prepare(svc_arg);
    SVC_START: start_test;
    SVC_FINISH: finish_test;
    SVC_BOOT: boot;
    SVC_REF: compute_ref;
    SVC_WAIT_END: wait_end;
    SVC_PROGRAM: program_settings;
    SVC_READBACK: expect_settings;
    SVC_RESULTS: begin
      expect_results;
      report_figures;
    end
    SVC_CLEAR: clear_status;
    default: fail("unknown helper request");
  endcase
  svc_valid = 1'b0;
end
