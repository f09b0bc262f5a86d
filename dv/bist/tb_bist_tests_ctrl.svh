// Handshake, abort, fetch error and reset tests

`define RES(name) `CPO_BIST_RES_``name

task automatic expect_status(input [3:0] result, input busy, input pending);
  reg [31:0] status;
  begin
    apb_read(`CPO_BIST_REG_STATUS, status);
    if (status[0] !== busy || status[1] !== pending || status[11:8] !== result) begin
      $display("[%0d] STATUS %h, expected busy %b pending %b result %0d", cycle, status, busy,
               pending, result);
      tb_error("STATUS differs from the expected");
    end
  end
endtask

task automatic wait_cycles(input integer count);
  repeat (count) @(negedge clk);
endtask

// Exit within 4 cycles of the cause that fixed the result
task automatic expect_exit_after(input [63:0] cause, input [8*40-1:0] what);
  begin
    $display("measured: X0 %0d cycles after %0s", mon_x0 - cause, what);
    if (!mon_exited || mon_x0 < cause || mon_x0 > cause + 4)
      tb_error("EXIT did not start within 4 cycles of the end cause");
  end
endtask

task automatic test_deny;
  begin
    svc(SVC_BOOT, 0);
    note("a chain failure first, whose records the next start clears");
    set_fault(0, 0, `TB_FAULT_BROKEN, 11, 3, 1'b0);
    svc(SVC_RUN, `RES(CHAIN_FAIL));
    clear_faults(0);
    offline.answer[0] = `TB_ANSWER_DENY;
    offline.answer_delay[0] = 25;
    note("Chirripo-DCLS denies the request");
    svc(SVC_RUN, `RES(DENIED));
    $display("measured: offline_req fell %0d cycles after the deny rose",
             mon_req_fall - mon_answer_rise);
    if (mon_req_fall > mon_answer_rise + 2) tb_error("offline_req did not fall within 2 cycles of the deny");
    if (mon_entered) tb_error("test mode entered after a deny");
    note("an ack and a deny together count as a deny");
    offline.answer[0] = `TB_ANSWER_BOTH;
    svc(SVC_RUN, `RES(DENIED));
    if (mon_entered) tb_error("test mode entered after an ack and a deny together");
    offline.answer[0] = `TB_ANSWER_ACK;
    note("the next test passes");
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// An abort while the request is unanswered, then the offline timeout
task automatic test_abort_offline_timeout;
  begin
    svc(SVC_BOOT, 0);
    s_offline_log = 5'd8;
    offline.answer_delay[0] = 500;
    svc(SVC_PREPARE, `RES(OFFLINE_TMO));
    svc(SVC_START, 0);
    wait (mon_req_rise != 64'd0 && cycle > mon_req_rise + 10);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    note("abort written while the request is unanswered");
    svc(SVC_WAIT_END, 0);
    want_pending = 1'b1;
    if (mon_irq_rise < mon_req_rise + 256 || mon_irq_rise > mon_req_rise + 256 + 4)
      tb_error("the offline timeout did not end the test within 4 cycles");
    svc(SVC_RESULTS, 0);
    wait (mon_answer_fall != 64'd0);
    if (mon_req_fall > mon_answer_rise + 2) tb_error("offline_req did not fall within 2 cycles of the late ack");
    if (mon_entered) tb_error("test mode entered after an offline timeout");
    wait_cycles(4);
    expect_status(`RES(OFFLINE_TMO), 1'b0, 1'b0);
    svc(SVC_CLEAR, 0);
    offline.answer_delay[0] = 8;
    s_offline_log = 5'd16;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// No answer in time, then a late answer that the controller must release
task automatic offline_timeout(input [1:0] answer);
  begin
    svc(SVC_BOOT, 0);
    s_offline_log = 5'd8;
    s_core = 2'd2;
    offline.answer[2] = answer;
    offline.answer_delay[2] = 420;
    svc(SVC_PREPARE, `RES(OFFLINE_TMO));
    svc(SVC_START, 0);
    svc(SVC_WAIT_END, 0);
    want_pending = 1'b1;
    $display("measured: test ended %0d cycles after offline_req rose, timeout 256",
             mon_irq_rise - mon_req_rise);
    if (mon_irq_rise < mon_req_rise + 256 || mon_irq_rise > mon_req_rise + 256 + 4)
      tb_error("the offline timeout did not end the test within 4 cycles");
    if (offline_req[2] !== 1'b1) tb_error("offline_req fell before an answer");
    svc(SVC_RESULTS, 0);

    note("a start is refused while PENDING is set");
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd1, 4'hF);
    wait_cycles(4);
    expect_status(`RES(OFFLINE_TMO), 1'b0, 1'b1);
    apb_expect(`CPO_BIST_REG_TEST_COUNT, test_count, 32'hFFFF_FFFF);

    note("the late answer is released");
    wait (mon_answer_rise != 64'd0);
    wait (mon_answer_fall != 64'd0);
    $display("measured: offline_req fell %0d cycles after the late answer rose",
             mon_req_fall - mon_answer_rise);
    if (mon_req_fall < mon_answer_rise || mon_req_fall > mon_answer_rise + 2)
      tb_error("offline_req did not fall within 2 cycles of the late answer");
    if (mon_entered) tb_error("test mode entered after an offline timeout");
    wait_cycles(4);
    expect_status(`RES(OFFLINE_TMO), 1'b0, 1'b0);
    svc(SVC_CLEAR, 0);

    note("the next test passes");
    offline.answer[2] = `TB_ANSWER_ACK;
    offline.answer_delay[2] = 9;
    s_offline_log = 5'd20;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// An error response with bursts outstanding at long latency, then an immediate second test
task automatic test_fetch_error;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_length = 17'd120;
    set_all_lengths(0, 120);
    s_patterns = 25'd8;
    mem.first_latency = 200;
    mem.error_enable = 1'b1;
    mem.error_address = s_base + 40'h1A0;
    mem.error_resp = 2'b10;
    note("SLVERR on beat 26 with bursts outstanding at 200-cycle latency");
    svc(SVC_PREPARE, `RES(FETCH_ERROR));
    svc(SVC_START, 0);
    svc(SVC_WAIT_END, 0);
    $display("measured: %0d bursts asked for, at most %0d outstanding, %0d after the error",
             mem.bursts, mem.max_outstanding, mem.ar_after_error);
    if (mem.ar_after_error != 0) tb_error("a burst was asked for after the error response");
    expect_exit_after(mem.error_cycle, "the error response");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    note("DECERR on the first beat, later bursts slower, and an abort in DRAIN");
    mem.error_address = s_base;
    mem.error_resp = 2'b11;
    s_chain_first = 1'b0;
    svc(SVC_PREPARE, `RES(FETCH_ERROR));
    svc(SVC_START, 0);
    wait (mem.bursts >= 1);
    mem.first_latency = 600;
    wait (mon_answer_fall != 64'd0);
    if (mem.outstanding == 0) tb_error("no burst was outstanding after the exit");
    apb_expect(`CPO_BIST_REG_STATUS, {24'd0, `CPO_BIST_ST_DRAIN, 4'd1}, 32'h0000_00F1);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_WAIT_END, 0);
    if (mem.ar_after_error != 0) tb_error("a burst was asked for after the error response");
    expect_exit_after(mem.error_cycle, "the error response");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    note("an immediate second test passes");
    mem.error_enable = 1'b0;
    mem.first_latency = 30;
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// A first step that waits past the fetch timeout with bursts still outstanding
task automatic test_fetch_timeout;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_length = 17'd120;
    set_all_lengths(0, 120);
    s_patterns = 25'd8;
    s_fetch_log = 5'd8;
    mem.first_latency = 700;
    note("first beat 700 cycles after its address, fetch timeout 256");
    svc(SVC_PREPARE, `RES(FETCH_TMO));
    svc(SVC_START, 0);
    svc(SVC_WAIT_END, 0);
    $display("measured: exit %0d cycles after E0, %0d bursts outstanding at most, last beat %0d cycles before the end",
             mon_x0 - mon_e0, mem.max_outstanding, mon_irq_rise - mem.last_r_cycle);
    if (mon_x0 < mon_e0 + 256 || mon_x0 > mon_e0 + s_settle + 256 + 64)
      tb_error("the fetch timeout did not end the test at its setting");
    if (mem.last_ar_cycle > mon_x0) tb_error("a burst was asked for after the fetch timeout");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    note("a step waiting in the middle of a load");
    mem.first_latency = 20;
    mem.latency_mode = `TB_LAT_FIXED;
    s_base = s_base + 40'h2_0000;
    s_chain_first = 1'b1;
    svc(SVC_PREPARE, `RES(FETCH_TMO));
    mem.error_enable = 1'b0;
    svc(SVC_START, 0);
    wait (mem.bursts >= 2);
    mem.first_latency = 900;
    svc(SVC_WAIT_END, 0);
    if (mem.last_ar_cycle > mon_x0) tb_error("a burst was asked for after the fetch timeout");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    note("an immediate second test passes");
    mem.first_latency = 30;
    s_fetch_log = 5'd12;
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// Abort in one step, then a test that passes
task automatic abort_in(input integer step);
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_length = 17'd48;
    set_all_lengths(0, 48);
    s_settle = 4'd15;
    s_init = 4'd2;
    offline.answer_delay[0] = 60;
    svc(SVC_PREPARE, `RES(ABORTED));
    if (step == `CPO_BIST_ST_OFFLINE) want_entered = 1'b0;
    svc(SVC_START, 0);
    case (step)
      `CPO_BIST_ST_OFFLINE: wait (mon_req_rise != 64'd0 && cycle > mon_req_rise + 10);
      `CPO_BIST_ST_ENTER: wait (mon_entered);
      `CPO_BIST_ST_CHAIN: wait (mon_segment == SEG_CHAIN && mon_seg_strobes > 30);
      `CPO_BIST_ST_LOAD:
      wait (mon_loads == 1 && !mon_in_capture && mon_segment == SEG_LOAD && mon_seg_strobes > 10);
      `CPO_BIST_ST_CAPTURE: wait (mon_loads == 2 && mon_in_capture);
      default: wait (mon_segment == SEG_UNLOAD && mon_seg_strobes > 5);
    endcase
    apb_expect(`CPO_BIST_REG_STATUS, {24'd0, step[3:0], 4'd1}, 32'h0000_00F1);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    $display("[%0d] abort written in step %0d", apb_cycle, step);
    svc(SVC_WAIT_END, 0);
    if (step == `CPO_BIST_ST_OFFLINE) begin
      if (mon_entered) tb_error("test mode entered after an abort in OFFLINE");
      $display("measured: offline_req fell %0d cycles after the ack rose",
               mon_req_fall - mon_answer_rise);
      if (mon_req_fall > mon_answer_rise + 2) tb_error("the ack was not released at once");
    end else begin
      expect_exit_after(apb_cycle, "the abort");
      if (s_mode == `CPO_BIST_MODE_DET && mem.last_present_cycle > apb_cycle + 2)
        tb_error("a read address was presented later than the second cycle after the abort");
    end
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("the next test passes");
    offline.answer_delay[0] = 8;
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// Aborts after the result is fixed, in EXIT and ONLINE, have no effect
task automatic test_abort_late;
  begin
    svc(SVC_BOOT, 0);
    offline.release_delay[0] = 12;
    note("abort in EXIT");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    wait (mon_exited && cycle > mon_x0 + 3);
    apb_expect(`CPO_BIST_REG_STATUS, {24'd0, `CPO_BIST_ST_EXIT, 4'd1}, 32'h0000_00F1);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_WAIT_END, 0);
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("abort in ONLINE");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    wait (mon_req_fall != 64'd0);
    apb_expect(`CPO_BIST_REG_STATUS, {24'd0, `CPO_BIST_ST_ONLINE, 4'd1}, 32'h0000_00F1);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_WAIT_END, 0);
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("abort in EXIT of a failing test keeps its result");
    set_fault(0, 0, `TB_FAULT_STUCK_CHAIN, 3, 0, 1'b1);
    svc(SVC_PREPARE, `RES(CHAIN_FAIL));
    svc(SVC_START, 0);
    wait (mon_exited);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_WAIT_END, 0);
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
  end
endtask

// Aborts in the last cycles of a test, up to the cycle in which busy falls
task automatic test_abort_end_cycle;
  reg [63:0] length;
  reg [63:0] back;
  begin
    svc(SVC_BOOT, 0);
    s_chain_first = 1'b0;
    note("a reference run sets the end cycle");
    svc(SVC_RUN, `RES(PASS));
    length = mon_irq_rise - mon_start;
    for (back = 4; back > 0; back = back - 1) begin
      $display("[%0d] abort %0d cycles before the cycle in which busy falls", cycle, back - 1);
      svc(SVC_PREPARE, `RES(PASS));
      svc(SVC_START, 0);
      apb_when = mon_start + length - (back - 1);
      apb_write(`CPO_BIST_REG_CTRL, 32'd2);
      if (apb_cycle != mon_start + length - (back - 1)) tb_error("the abort missed its cycle");
      svc(SVC_WAIT_END, 0);
      if (mon_irq_rise - mon_start != length) tb_error("the test length changed between runs");
      svc(SVC_RESULTS, 0);
      svc(SVC_CLEAR, 0);
    end

    note("STATUS read in the cycle before busy falls and in the cycle it falls");
    for (back = 2; back > 0; back = back - 1) begin
      offline.answer[0] = `TB_ANSWER_DENY;
      svc(SVC_RUN, `RES(DENIED));
      offline.answer[0] = `TB_ANSWER_ACK;
      svc(SVC_PREPARE, `RES(PASS));
      svc(SVC_START, 0);
      apb_when = mon_start + length - (back - 1);
      apb_access(1'b0, `CPO_BIST_REG_STATUS, 32'd0, 4'h0);
      $display("[%0d] STATUS %h with irq_o %b in cycle %0d, %0d before the end of the reference run",
               cycle, apb_rdata, apb_irq, apb_cycle, back - 1);
      if (back == 2 && (apb_rdata[0] !== 1'b1 || apb_rdata[11:8] !== `RES(DENIED) || apb_irq !== 1'b0))
        tb_error("busy, RESULT or irq_o changed before the cycle in which busy falls");
      if (back == 1 && (apb_rdata[0] !== 1'b0 || apb_rdata[11:8] !== `RES(PASS) || apb_irq !== 1'b1))
        tb_error("busy and RESULT did not change in the cycle in which busy falls");
      svc(SVC_WAIT_END, 0);
      if (mon_irq_rise != apb_cycle + back - 1) tb_error("irq_o did not rise in the cycle in which busy falls");
      svc(SVC_RESULTS, 0);
      svc(SVC_CLEAR, 0);
    end
  end
endtask

// Abort with bursts outstanding at long latency, then an immediate second test
task automatic test_abort_bursts;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_length = 17'd200;
    set_all_lengths(0, 200);
    s_patterns = 25'd4;
    mem.first_latency = 200;
    svc(SVC_PREPARE, `RES(ABORTED));
    svc(SVC_START, 0);
    wait (mem.outstanding >= 2 && mon_loads == 0 && mon_seg_strobes > 0);
    $display("[%0d] abort with %0d bursts outstanding", cycle, mem.outstanding);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_WAIT_END, 0);
    expect_exit_after(apb_cycle, "the abort");
    if (mem.last_present_cycle > apb_cycle + 2)
      tb_error("a read address was presented later than the second cycle after the abort");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("an immediate second test passes");
    s_base = s_base + 40'h40_0000;
    mem.first_latency = 40;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

task automatic test_abort_idle;
  begin
    svc(SVC_BOOT, 0);
    svc(SVC_RUN, `RES(PASS));
    note("abort while idle");
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    wait_cycles(20);
    expect_status(`RES(PASS), 1'b0, 1'b0);
    apb_expect(`CPO_BIST_REG_TEST_COUNT, test_count, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_IRQ_STATUS, 32'd0, 32'hFFFF_FFFF);
    if (offline_req !== 4'd0) tb_error("an abort while idle raised offline_req");
  end
endtask

// START while busy, and START with ABORT in one write
task automatic test_start_busy;
  begin
    svc(SVC_BOOT, 0);
    note("start and abort in one write while idle");
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd3, 4'hF);
    wait_cycles(10);
    if (offline_req !== 4'd0) tb_error("a refused start raised offline_req");
    expect_status(`RES(NONE), 1'b0, 1'b0);
    note("start while busy");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    wait (mon_entered);
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd1, 4'hF);
    note("start and abort in one write while busy");
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd3, 4'hF);
    svc(SVC_FINISH, 0);
  end
endtask

// Settings written during a test change only the next one
task automatic test_settings_mid_test;
  begin
    svc(SVC_BOOT, 0);
    s_length = 17'd24;
    set_all_lengths(0, 24);
    set_all_lengths(1, 17);
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    save_settings;
    s_core = 2'd1;
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_pulses = 2'd2;
    s_settle = 4'd5;
    s_divider = 5'd3;
    s_init = 4'd4;
    s_length = 17'd17;
    s_patterns = 25'd3;
    s_seed = next_random();
    s_mask = next_random();
    s_base = s_base + 40'h7_7000;
    s_expect = next_random();
    s_offline_log = 5'd19;
    s_fetch_log = 5'd18;
    note("every setting written during the test");
    svc(SVC_PROGRAM, 0);
    svc(SVC_READBACK, 0);
    if (!mon_active || mon_exited) tb_error("the test ended before the writes were checked");
    restore_settings;
    svc(SVC_FINISH, 0);
    note("the next test takes the written settings");
    s_core = 2'd1;
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_pulses = 2'd2;
    s_settle = 4'd5;
    s_divider = 5'd3;
    s_init = 4'd4;
    s_length = 17'd17;
    s_patterns = 25'd3;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// Reset in mid-test, with a transfer whose setup phase is in cycle 0
task automatic test_reset_mid_test;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_length = 17'd100;
    set_all_lengths(0, 100);
    s_patterns = 25'd12;
    mem.first_latency = 150;
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    wait ((mon_loads >= 1 && mem.outstanding > 0) || mon_exited);
    if (mon_exited) tb_error("no burst was outstanding in a load");
    note("reset with bursts outstanding in a load");
    reset_with_read(`CPO_BIST_REG_ID, `CPO_BIST_ID_VALUE);
    expect_reset_values;
    note("the next test passes");
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
    note("reset during the exit");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    wait (mon_exited && cycle > mon_x0 + 10);
    reset_with_read(`CPO_BIST_REG_STATUS, 32'd0);
    expect_reset_values;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// An abort written in the cycle in which an error response is taken: the error wins
task automatic test_error_abort_same_cycle;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    mem.first_latency = 200;
    mem.error_enable = 1'b1;
    mem.error_address = s_base;
    mem.error_resp = 2'b10;
    svc(SVC_PREPARE, `RES(FETCH_ERROR));
    svc(SVC_START, 0);
    wait (mem.bursts >= 1);
    apb_when = mem.first_ar_cycle + 200;
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_WAIT_END, 0);
    $display("[%0d] abort in cycle %0d, error response taken in cycle %0d", cycle, apb_cycle,
             mem.error_cycle);
    if (apb_cycle != mem.error_cycle) tb_error("the abort and the error response missed each other");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("the next test passes");
    mem.error_enable = 1'b0;
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// Writes of 1 to IRQ_STATUS and FAULT_STATUS in the last busy cycle meet the end of the test
task automatic test_clear_at_end;
  reg [63:0] length;
  begin
    svc(SVC_BOOT, 0);
    s_chain_first = 1'b0;
    set_fault(0, 0, `TB_FAULT_STUCK_AT, 9, 4, 1'b1);
    s_patterns = 25'd6;
    note("a reference run of a failing test sets the end cycle");
    svc(SVC_FAULT_RUN, `RES(SIG_FAIL));
    length = mon_irq_rise - mon_start;
    note("IRQ_STATUS written in the cycle before busy falls");
    svc(SVC_FAULT_RUN, `RES(SIG_FAIL));
    s_expect = ref_good_signature;
    use_ref_expect = 1'b0;
    svc(SVC_PREPARE, `RES(SIG_FAIL));
    svc(SVC_START, 0);
    apb_when = mon_start + length - 1;
    apb_write(`CPO_BIST_REG_IRQ_STATUS, 32'd1);
    if (apb_cycle != mon_start + length - 1) tb_error("the write missed its cycle");
    svc(SVC_WAIT_END, 0);
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("FAULT_STATUS written in the cycle before busy falls");
    svc(SVC_PREPARE, `RES(SIG_FAIL));
    svc(SVC_START, 0);
    apb_when = mon_start + length - 1;
    apb_write(`CPO_BIST_REG_FAULT_STATUS, 32'd1);
    svc(SVC_WAIT_END, 0);
    svc(SVC_RESULTS, 0);
    note("IRQ_STATUS written in the cycle in which busy falls");
    svc(SVC_CLEAR, 0);
    svc(SVC_PREPARE, `RES(SIG_FAIL));
    svc(SVC_START, 0);
    apb_when = mon_start + length;
    apb_write(`CPO_BIST_REG_IRQ_STATUS, 32'd1);
    wait_cycles(2);
    $display("measured: IRQ_STATUS written in the cycle busy fell reads %b two cycles later", irq_o);
    apb_write(`CPO_BIST_REG_IRQ_STATUS, 32'd1);
    apb_write(`CPO_BIST_REG_FAULT_STATUS, 32'd1);
    use_ref_expect = 1'b1;
  end
endtask

// START in the last cycle in which BUSY reads 1 is refused, and in the next one taken
task automatic test_start_end_cycle;
  reg [63:0] length;
  reg [63:0] first_start;
  begin
    svc(SVC_BOOT, 0);
    s_chain_first = 1'b0;
    note("a reference run sets the end cycle");
    svc(SVC_RUN, `RES(PASS));
    length = mon_irq_rise - mon_start;
    $display("measured: busy fell %0d cycles after the start, the answer %0d", length,
             mon_answer_fall - mon_start);

    note("STATUS read in the cycle before busy falls");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    apb_when = mon_start + length - 1;
    apb_expect(`CPO_BIST_REG_STATUS, 32'd1, 32'h0000_0001);
    if (apb_cycle != mon_start + length - 1) tb_error("the read missed its cycle");
    svc(SVC_FINISH, 0);
    if (mon_irq_rise - mon_start != length) tb_error("the test length changed between runs");

    note("START in the cycle before busy falls is refused");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    apb_when = mon_start + length - 1;
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd1, 4'hF);
    if (apb_cycle != mon_start + length - 1) tb_error("the start missed its cycle");
    svc(SVC_FINISH, 0);
    if (mon_irq_rise - mon_start != length) tb_error("the test length changed between runs");
    wait_cycles(20);
    if (offline_req !== 4'd0) tb_error("a refused start raised offline_req");
    expect_status(`RES(PASS), 1'b0, 1'b0);
    apb_expect(`CPO_BIST_REG_TEST_COUNT, test_count, 32'hFFFF_FFFF);

    note("START in the cycle in which busy falls is taken");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    first_start = mon_start;
    wait (mon_answer_fall != 64'd0);
    apb_when = first_start + length;
    svc(SVC_START, 0);
    if (apb_cycle != first_start + length) tb_error("the start missed its cycle");
    expect_status(`RES(PASS), 1'b1, 1'b0);
    test_count = test_count + 1;
    apb_expect(`CPO_BIST_REG_TEST_COUNT, test_count, 32'hFFFF_FFFF);
    apb_write(`CPO_BIST_REG_IRQ_STATUS, 32'd1);
    // Forget the first test's end, which the monitor saw after it was armed for the second
    mon_irq_rise = 64'd0;
    svc(SVC_FINISH, 0);
  end
endtask

// Error responses on eight beats in a row: the first one ends the test
task automatic test_fetch_error_beats;
  reg [63:0] first_error;
  reg [63:0] limit;
  integer errors;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_length = 17'd120;
    set_all_lengths(0, 120);
    s_patterns = 25'd8;
    mem.error_enable = 1'b1;
    mem.error_address = {s_base[39:7] + 33'd1, 7'd0};
    mem.error_resp = 2'b10;
    note("SLVERR on every beat of the second burst");
    svc(SVC_PREPARE, `RES(FETCH_ERROR));
    svc(SVC_START, 0);

    // Move the error address one beat on after each error beat
    errors = 0;
    first_error = 64'd0;
    limit = cycle + 64'd20000;
    while (errors < 8 && cycle < limit) begin
      @(negedge clk);
      if (m_axi_rvalid && m_axi_rresp[1]) begin
        if (errors == 0) first_error = cycle;
        errors = errors + 1;
        mem.error_address = mem.error_address + 40'h10;
      end
    end
    mem.error_enable = 1'b0;
    $display("measured: %0d error beats from cycle %0d", errors, first_error);
    if (errors != 8) tb_error("fewer than eight error beats were sent");

    svc(SVC_WAIT_END, 0);
    if (mem.last_present_cycle > first_error + 2)
      tb_error("a read address was presented later than the second cycle after the first error");
    expect_exit_after(first_error, "the first error response");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    note("an immediate second test passes");
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// STATUS read in the COMPARE cycle, the cycle after the unload's last strobe
task automatic test_status_compare;
  reg [63:0] offset;
  reg [63:0] read_cycle;
  begin
    svc(SVC_BOOT, 0);
    s_chain_first = 1'b0;
    note("a reference run sets the COMPARE cycle");
    svc(SVC_RUN, `RES(PASS));
    offset = mon_last_strobe + 1 - mon_start;
    note("STATUS read in the COMPARE cycle");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    apb_when = mon_start + offset;
    apb_expect(`CPO_BIST_REG_STATUS, {20'd0, `RES(PASS), `CPO_BIST_ST_COMPARE, 4'd1},
               32'hFFFF_FFFF);
    read_cycle = apb_cycle;
    if (read_cycle != mon_start + offset) tb_error("the read missed its cycle");
    svc(SVC_FINISH, 0);
    if (mon_last_strobe + 1 != read_cycle) tb_error("the read was not in the COMPARE cycle");
  end
endtask

// An abort written in the COMPARE cycle: the abort wins over the compare fixed in that cycle
task automatic test_abort_compare;
  reg [63:0] offset;
  reg [63:0] abort_cycle;
  begin
    svc(SVC_BOOT, 0);
    s_chain_first = 1'b0;
    note("a reference run sets the COMPARE cycle");
    svc(SVC_RUN, `RES(PASS));
    offset = mon_last_strobe + 1 - mon_start;
    note("abort written in the COMPARE cycle");
    svc(SVC_PREPARE, `RES(ABORTED));
    svc(SVC_START, 0);
    apb_when = mon_start + offset;
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    abort_cycle = apb_cycle;
    if (abort_cycle != mon_start + offset) tb_error("the abort missed its cycle");
    svc(SVC_WAIT_END, 0);
    if (mon_last_strobe + 1 != abort_cycle) tb_error("the abort was not in the COMPARE cycle");
    expect_exit_after(abort_cycle, "the abort");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);
    note("the next test passes");
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// Aborts in the cycle in which the chain check is final, and in the cycle after it
task automatic test_abort_chain_end;
  reg [63:0] offset;
  reg [63:0] abort_cycle;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_CHAIN;
    note("a reference run sets the cycle of the last chain strobe");
    svc(SVC_RUN, `RES(PASS));
    offset = mon_chain_end - mon_start;

    note("abort written in the third cycle after the last chain strobe");
    svc(SVC_PREPARE, `RES(ABORTED));
    svc(SVC_START, 0);
    apb_when = mon_start + offset + 3;
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    abort_cycle = apb_cycle;
    svc(SVC_WAIT_END, 0);
    if (mon_chain_end + 3 != abort_cycle) tb_error("the abort missed its cycle");
    expect_exit_after(abort_cycle, "the abort");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    note("abort written in the fourth cycle, after the chain result is fixed");
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    apb_when = mon_start + offset + 4;
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    abort_cycle = apb_cycle;
    svc(SVC_FINISH, 0);
    if (mon_chain_end + 4 != abort_cycle) tb_error("the abort missed its cycle");
  end
endtask

task automatic run_ctrl_test(output found);
  begin
    found = 1'b1;
    if (test_name == "deny") test_deny;
    else if (test_name == "offline_timeout_ack") offline_timeout(`TB_ANSWER_ACK);
    else if (test_name == "offline_timeout_deny") offline_timeout(`TB_ANSWER_DENY);
    else if (test_name == "fetch_error") test_fetch_error;
    else if (test_name == "fetch_timeout") test_fetch_timeout;
    else if (test_name == "abort_offline") abort_in(`CPO_BIST_ST_OFFLINE);
    else if (test_name == "abort_enter") abort_in(`CPO_BIST_ST_ENTER);
    else if (test_name == "abort_chain") abort_in(`CPO_BIST_ST_CHAIN);
    else if (test_name == "abort_load") abort_in(`CPO_BIST_ST_LOAD);
    else if (test_name == "abort_capture") abort_in(`CPO_BIST_ST_CAPTURE);
    else if (test_name == "abort_unload") abort_in(`CPO_BIST_ST_UNLOAD);
    else if (test_name == "abort_compare") test_abort_compare;
    else if (test_name == "abort_chain_end") test_abort_chain_end;
    else if (test_name == "status_compare") test_status_compare;
    else if (test_name == "abort_late") test_abort_late;
    else if (test_name == "abort_end_cycle") test_abort_end_cycle;
    else if (test_name == "abort_bursts") test_abort_bursts;
    else if (test_name == "abort_idle") test_abort_idle;
    else if (test_name == "start_busy") test_start_busy;
    else if (test_name == "settings_mid_test") test_settings_mid_test;
    else if (test_name == "reset_mid_test") test_reset_mid_test;
    else if (test_name == "error_abort_same_cycle") test_error_abort_same_cycle;
    else if (test_name == "abort_offline_timeout") test_abort_offline_timeout;
    else if (test_name == "clear_at_end") test_clear_at_end;
    else if (test_name == "start_end_cycle") test_start_end_cycle;
    else if (test_name == "fetch_error_beats") test_fetch_error_beats;
    else found = 1'b0;
  end
endtask
