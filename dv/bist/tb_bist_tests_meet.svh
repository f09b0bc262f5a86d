// Meeting causes, start records and reset tests

// Write CTRL.ABORT with its access phase in the given cycle
task automatic abort_at(input [63:0] target);
  begin
    apb_when = target;
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    $display("[%0d] abort written in cycle %0d", cycle, apb_cycle);
    if (apb_cycle != target) tb_error("the abort missed its cycle");
  end
endtask

// Check that EXIT started 1 to 4 cycles after the cause that fixed the result
task automatic expect_exit_window(input [63:0] cause, input [8*40-1:0] what);
  integer gap;
  begin
    gap = mon_x0 - cause;
    if (!mon_exited) tb_error("the test never left test mode");
    else begin
      $display("measured: X0 %0d cycles after %0s", gap, what);
      if (gap < 1 || gap > 4) tb_error("EXIT did not start 1 to 4 cycles after the end cause");
    end
  end
endtask

task automatic expect_fetch_stopped(input [63:0] cause);
  begin
    if (mem.bursts != 0 && mem.last_present_cycle > cause + 2)
      tb_error("a read address was presented later than the second cycle after the end cause");
  end
endtask

// An abort swept across the cycle in which an error response is taken
task automatic test_abort_error_sweep;
  reg [63:0] error_offset;
  reg [63:0] error_cycle;
  reg [63:0] abort_cycle;
  reg [63:0] cause;
  integer index;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_patterns = 25'd8;
    s_base = {s_base[39:7], 7'd0};
    mem.first_latency = 5;
    mem.error_enable = 1'b1;
    mem.error_address = s_base + 40'h20;
    mem.error_resp = 2'b10;

    note("a reference run sets the cycle of the SLVERR on beat 2");
    svc(SVC_RUN, `RES(FETCH_ERROR));
    if (!mem.error_sent) tb_error("the reference run saw no error response");
    error_offset = mem.error_cycle - mon_start;
    expect_exit_window(mem.error_cycle, "the error response");

    // Sweep the abort from e - 3 to e + 1. It must end as ABORTED before e and
    // as FETCH_ERROR from e on.
    for (index = 0; index < 5; index = index + 1) begin
      $display("[%0d] abort in cycle e %0s %0d", cycle, index < 3 ? "-" : "+",
               index < 3 ? 3 - index : index - 3);
      svc(SVC_PREPARE, index < 3 ? `RES(ABORTED) : `RES(FETCH_ERROR));
      svc(SVC_START, 0);
      error_cycle = mon_start + error_offset;
      abort_cycle = error_cycle - 3 + index;
      abort_at(abort_cycle);
      svc(SVC_WAIT_END, 0);
      if (mem.error_cycle != error_cycle) tb_error("the error response moved between runs");
      cause = index < 3 ? abort_cycle : error_cycle;
      expect_exit_window(cause, index < 3 ? "the abort" : "the error response");
      expect_fetch_stopped(cause);
      svc(SVC_RESULTS, 0);
      svc(SVC_CLEAR, 0);
    end

    note("the next test passes");
    mem.error_enable = 1'b0;
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// Slow every burst after the second, so that a step in mid-load waits
task automatic slow_stream;
  begin
    mem.first_latency = 20;
    wait (mem.bursts >= 2);
    mem.first_latency = 900;
  end
endtask

// An abort swept across the cycle in which a fetch timeout is taken. At DIVIDER 1 the step
// after the strobe of cycle s begins its wait in its own strobe cycle, s + 1, so the timeout is
// taken in s + 1 + 2^8.
task automatic test_abort_fetch_timeout_sweep;
  localparam WAIT = 256;
  reg [63:0] stall_offset;
  reg [63:0] timeout_cycle;
  reg [63:0] abort_cycle;
  reg [63:0] cause;
  integer index;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_length = 17'd120;
    set_all_lengths(0, 120);
    s_patterns = 25'd8;
    s_fetch_log = 5'd8;

    note("a reference run sets the last strobe before the wait");
    svc(SVC_PREPARE, `RES(FETCH_TMO));
    svc(SVC_START, 0);
    slow_stream;
    svc(SVC_WAIT_END, 0);
    stall_offset = mon_last_strobe - mon_start;
    $display("measured: last strobe %0d cycles after the start", stall_offset);
    expect_exit_window(mon_last_strobe + 1 + WAIT, "the fetch timeout");
    svc(SVC_RESULTS, 0);
    svc(SVC_CLEAR, 0);

    // Sweep the abort from T - 3 to T + 1. It must end as ABORTED before T and
    // as FETCH_TIMEOUT from T on.
    for (index = 0; index < 5; index = index + 1) begin
      $display("[%0d] abort in cycle T %0s %0d", cycle, index < 3 ? "-" : "+",
               index < 3 ? 3 - index : index - 3);
      svc(SVC_PREPARE, index < 3 ? `RES(ABORTED) : `RES(FETCH_TMO));
      svc(SVC_START, 0);
      slow_stream;
      timeout_cycle = mon_start + stall_offset + 1 + WAIT;
      abort_cycle = timeout_cycle - 3 + index;
      abort_at(abort_cycle);
      svc(SVC_WAIT_END, 0);
      if (mon_last_strobe != mon_start + stall_offset) tb_error("the wait moved between runs");
      cause = index < 3 ? abort_cycle : timeout_cycle;
      expect_exit_window(cause, index < 3 ? "the abort" : "the fetch timeout");
      expect_fetch_stopped(cause);
      svc(SVC_RESULTS, 0);
      svc(SVC_CLEAR, 0);
    end

    note("the next test passes");
    mem.first_latency = 30;
    s_fetch_log = 5'd12;
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// An abort swept across the cycle in which the deny is seen
task automatic test_abort_deny_sweep;
  reg [63:0] deny_offset;
  reg [63:0] deny_cycle;
  integer index;
  begin
    svc(SVC_BOOT, 0);
    offline.answer[0] = `TB_ANSWER_DENY;
    offline.answer_delay[0] = 20;

    note("a reference run sets the cycle in which the deny is seen");
    svc(SVC_RUN, `RES(DENIED));
    deny_offset = offline.answer_rise[0] - mon_start;

    // Sweep the abort from D - 3 to D + 1. It must end as ABORTED before D and
    // as DENIED from D on.
    for (index = 0; index < 5; index = index + 1) begin
      $display("[%0d] abort in cycle D %0s %0d", cycle, index < 3 ? "-" : "+",
               index < 3 ? 3 - index : index - 3);
      svc(SVC_PREPARE, index < 3 ? `RES(ABORTED) : `RES(DENIED));
      want_entered = 1'b0;
      svc(SVC_START, 0);
      deny_cycle = mon_start + deny_offset;
      abort_at(deny_cycle - 3 + index);
      svc(SVC_WAIT_END, 0);
      if (offline.answer_rise[0] != deny_cycle) tb_error("the deny moved between runs");
      if (mon_entered) tb_error("test mode entered around a deny");
      $display("measured: offline_req fell %0d cycles after the deny rose",
               mon_req_fall - mon_answer_rise);
      if (mon_req_fall > mon_answer_rise + 2)
        tb_error("offline_req did not fall within 2 cycles of the deny");
      svc(SVC_RESULTS, 0);
      svc(SVC_CLEAR, 0);
    end

    note("the next test passes");
    offline.answer[0] = `TB_ANSWER_ACK;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// An abort swept across the offline timeout, which wins at every point of the sweep
task automatic test_abort_offline_timeout_sweep;
  localparam WAIT = 256;
  reg [63:0] request_offset;
  reg [63:0] timeout_cycle;
  integer index;
  begin
    svc(SVC_BOOT, 0);
    s_offline_log = 5'd8;
    offline.answer_delay[0] = 400;

    for (index = 0; index < 6; index = index + 1) begin
      if (index == 0) note("a reference run sets the cycle of the request");
      else
        $display("[%0d] abort in cycle T %0s %0d", cycle, index < 4 ? "-" : "+",
                 index < 4 ? 4 - index : index - 4);
      svc(SVC_PREPARE, `RES(OFFLINE_TMO));
      svc(SVC_START, 0);
      if (index == 0) begin
        wait (mon_req_rise != 64'd0);
        request_offset = mon_req_rise - mon_start;
      end
      timeout_cycle = mon_start + request_offset + WAIT;
      if (index != 0) abort_at(timeout_cycle - 4 + index);
      svc(SVC_WAIT_END, 0);
      want_pending = 1'b1;
      if (mon_req_rise != mon_start + request_offset) tb_error("the request moved between runs");
      if (mon_irq_rise < timeout_cycle || mon_irq_rise > timeout_cycle + 4)
        tb_error("the offline timeout did not end the test within 4 cycles");
      svc(SVC_RESULTS, 0);

      // Wait for the late ack and its release
      wait (mon_answer_fall != 64'd0);
      if (mon_req_fall > mon_answer_rise + 2)
        tb_error("offline_req did not fall within 2 cycles of the late ack");
      if (mon_entered) tb_error("test mode entered after an offline timeout");
      wait_cycles(4);
      expect_status(`RES(OFFLINE_TMO), 1'b0, 1'b0);
      svc(SVC_CLEAR, 0);
    end

    note("an ack seen in R + 255 is in time");
    offline.answer_delay[0] = WAIT - 1;
    svc(SVC_RUN, `RES(PASS));
    if (offline.answer_rise[0] != mon_req_rise + WAIT - 1) tb_error("the ack missed its cycle");

    note("an ack seen in R + 256 is not");
    offline.answer_delay[0] = WAIT;
    svc(SVC_PREPARE, `RES(OFFLINE_TMO));
    svc(SVC_START, 0);
    svc(SVC_WAIT_END, 0);
    if (offline.answer_rise[0] != mon_req_rise + WAIT) tb_error("the ack missed its cycle");
    wait (mon_answer_fall != 64'd0);
    wait_cycles(4);
    if (mon_entered) tb_error("test mode entered after an offline timeout");
    expect_status(`RES(OFFLINE_TMO), 1'b0, 1'b0);
    apb_expect(`CPO_BIST_REG_FAULT_STATUS, 32'd1, 32'hFFFF_FFFF);
    test_count = test_count + 1;
    apb_expect(`CPO_BIST_REG_TEST_COUNT, test_count, 32'hFFFF_FFFF);
    svc(SVC_CLEAR, 0);

    note("the next test passes");
    offline.answer_delay[0] = 8;
    s_offline_log = 5'd16;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// An abort swept from the cycle before the ack is seen to the end of the ENTER settle
task automatic test_abort_ack_sweep(input [3:0] settle);
  reg [63:0] ack_offset;
  reg [63:0] ack_cycle;
  reg [63:0] abort_cycle;
  integer index;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_settle = settle;
    offline.answer_delay[0] = 12;

    note("a reference run sets the cycle in which the ack is seen");
    svc(SVC_RUN, `RES(PASS));
    ack_offset = offline.answer_rise[0] - mon_start;
    $display("measured: E0 %0d cycles after the ack", mon_e0 - offline.answer_rise[0]);

    // An abort before the ack is in OFFLINE, and from the ack on in ENTER
    for (index = 0; index <= settle + 1; index = index + 1) begin
      $display("[%0d] abort in cycle A %0s %0d, settle %0d", cycle, index == 0 ? "-" : "+",
               index == 0 ? 1 : index - 1, settle);
      svc(SVC_PREPARE, `RES(ABORTED));
      if (index == 0) want_entered = 1'b0;
      svc(SVC_START, 0);
      ack_cycle = mon_start + ack_offset;
      abort_cycle = ack_cycle - 1 + index;
      abort_at(abort_cycle);
      svc(SVC_WAIT_END, 0);
      if (offline.answer_rise[0] != ack_cycle) tb_error("the ack moved between runs");
      if (index == 0) begin
        if (mon_entered) tb_error("test mode entered after an abort in OFFLINE");
        $display("measured: offline_req fell %0d cycles after the ack rose",
                 mon_req_fall - mon_answer_rise);
        if (mon_req_fall > mon_answer_rise + 2)
          tb_error("the ack was not released within 2 cycles");
      end else if (!mon_entered) tb_error("test mode not entered after an abort in ENTER");
      else begin
        $display("measured: E0 %0d cycles after the ack, %0d gated cycles", mon_e0 - ack_cycle,
                 mon_x0 - mon_e0);
        expect_exit_window(abort_cycle, "the abort");
        expect_fetch_stopped(abort_cycle);
      end
      svc(SVC_RESULTS, 0);
      svc(SVC_CLEAR, 0);
    end

    note("the next test passes");
    s_base = s_base + 40'h1_0000;
    svc(SVC_RUN, `RES(PASS));
  end
endtask

// One APB transfer on the pins, from a negedge, so that the next can follow back to back
task automatic pin_transfer(input write, input [11:0] address, input [31:0] data,
                            output [31:0] read_data, output error, output [63:0] when);
  begin
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = address;
    s_apb_pwdata = write ? data : 32'hDEAD_BEEF;
    s_apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    read_data = s_apb_prdata;
    error = s_apb_pslverr;
    when = cycle;
    if (s_apb_pready !== 1'b1) tb_error("PREADY low in an access phase");
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  end
endtask

// Read a register two cycles before a start written in cycle s, and three times after it,
// from s + 2 or, with late set, from s + 3
task automatic start_with_reads(input [11:0] address, input [31:0] previous, input [31:0] cleared,
                                input [31:0] mask, input late);
  reg [31:0] data;
  reg error;
  reg [63:0] when;
  integer index;
  begin
    start_setup;
    @(negedge clk);
    pin_transfer(1'b0, address, 32'd0, data, error, when);
    $display("[%0d] %h reads %h two cycles before the start", when, address, data);
    if ((data & mask) !== (previous & mask))
      tb_error("a record differs from the last test's before the start");
    pin_transfer(1'b1, `CPO_BIST_REG_CTRL, 32'd1, data, error, when);
    mon_start = when;
    if (error !== 1'b0) tb_error("the start was refused");
    note("test started");
    if (late) @(negedge clk);
    for (index = 0; index < 3; index = index + 1) begin
      pin_transfer(1'b0, address, 32'd0, data, error, when);
      $display("[%0d] %h reads %h in cycle s + %0d", when, address, data, when - mon_start);
      if ((data & mask) !== (cleared & mask)) begin
        $display("[%0d] expected %h under mask %h", when, cleared, mask);
        tb_error("a record was not cleared by the start");
      end
    end
  end
endtask

// Records that a start clears read 0 from the first cycle in which a read can follow it
task automatic test_start_clears_records;
  reg [63:0] previous;
  reg [31:0] fail_record;
  integer index;
  begin
    svc(SVC_BOOT, 0);
    s_chain_first = 1'b0;
    note("a first test leaves a signature and a pattern count");
    svc(SVC_RUN, `RES(PASS));

    for (index = 0; index < 8; index = index + 1) begin
      previous = ref_signature;
      s_seed = next_random() | 64'd1;
      svc(SVC_PREPARE, `RES(PASS));
      case (index / 2)
        0: begin
          note("SIGNATURE_LO around the start");
          start_with_reads(`CPO_BIST_REG_SIG_LO, previous[31:0], 32'd0, 32'hFFFF_FFFF, index % 2);
        end
        1: begin
          note("SIGNATURE_HI around the start");
          start_with_reads(`CPO_BIST_REG_SIG_HI, previous[63:32], 32'd0, 32'hFFFF_FFFF, index % 2);
        end
        2: begin
          note("PATTERNS_DONE around the start");
          start_with_reads(`CPO_BIST_REG_PATTERNS_DONE, {7'd0, s_patterns}, 32'd0, 32'hFFFF_FFFF,
                           index % 2);
        end
        default: begin
          note("STATUS around the start, busy from the start and RESULT until the end");
          start_with_reads(`CPO_BIST_REG_STATUS, {20'd0, `RES(PASS), 8'h00},
                           {20'd0, `RES(PASS), 8'h01}, 32'h0000_0F03, index % 2);
        end
      endcase
      svc(SVC_FINISH, 0);
    end

    note("a failing chain test leaves a FAIL_CHAIN record");
    s_chain_first = 1'b1;
    set_fault(0, 0, `TB_FAULT_BROKEN, 29, 7, 1'b1);
    set_fault(0, 1, `TB_FAULT_BROKEN, 44, 0, 1'b0);
    svc(SVC_RUN, `RES(CHAIN_FAIL));
    for (index = 0; index < 2; index = index + 1) begin
      fail_record = {17'd0, ref_fail_count, 2'd0, ref_fail_first};
      svc(SVC_PREPARE, `RES(CHAIN_FAIL));
      note("FAIL_CHAIN around the start");
      start_with_reads(`CPO_BIST_REG_FAIL_CHAIN, fail_record, 32'd0, 32'hFFFF_FFFF, index % 2);
      svc(SVC_FINISH, 0);
    end
  end
endtask

// Check every output against its value in reset
task automatic expect_reset_outputs;
  begin
    if (core_test_mode !== 4'd0 || core_scan_en !== 4'd0 || core_clk_en !== 4'hF ||
        core_scan_in !== '0 || core_reset !== 4'd0)
      tb_error("a core port is not at its functional value in reset");
    if (offline_req !== 4'd0) tb_error("offline_req high in reset");
    if (m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0 || s_apb_pready !== 1'b0)
      tb_error("ARVALID, RREADY or PREADY high in reset");
    if (irq_o !== 1'b0 || fault_o !== `CPO_BIST_FAULT_OK)
      tb_error("irq_o or fault_o not at its reset value in reset");
  end
endtask

// Hold reset for the given number of edges from a negedge, then read a register in a
// transfer whose setup phase is in cycle 0
task automatic reset_pulse(input integer length, input [11:0] address, input [31:0] value);
  begin
    rst_n = 1'b0;
    mon_active = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    repeat (length) begin
      @(negedge clk);
      expect_reset_outputs;
    end
    $display("[%0d] reset held for %0d cycles", cycle, length);
    rst_n = 1'b1;
    s_apb_psel = 1'b1;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = address;
    s_apb_pstrb = 4'h0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    if (cycle != 64'd1 || s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 || s_apb_prdata !== value)
    begin
      $display("[%0d] first transfer after reset: PREADY %b PSLVERR %b PRDATA %h, expected %h",
               cycle, s_apb_pready, s_apb_pslverr, s_apb_prdata, value);
      tb_error("a transfer set up in cycle 0 did not complete in cycle 1");
    end
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    test_count = 32'd0;
    if (offline_req !== 4'd0 || core_test_mode !== 4'd0 || core_reset !== 4'd0)
      tb_error("offline_req, test mode or a core reset after the reset");
  end
endtask

// Take the settings' reset values as the next test's
task automatic reset_settings;
  begin
    s_core = 2'd0;
    s_mode = `CPO_BIST_MODE_PRPG;
    s_chain_first = 1'b0;
    s_pulses = 2'd1;
    s_settle = 4'd2;
    s_divider = 5'd1;
    s_init = 4'd0;
    s_length = 17'd16;
    s_patterns = 25'd1;
    s_seed = 64'd1;
    s_mask = 64'd0;
    s_base = 40'd0;
    s_expect = 64'd0;
    s_offline_log = 5'd16;
    s_fetch_log = 5'd16;
  end
endtask

// A PRPG test at DIVIDER 2 that passes, then a reset, then a test at once
task automatic test_reset_after_pass;
  integer length;
  begin
    svc(SVC_BOOT, 0);
    for (length = 1; length <= 5; length = length + 4) begin
      $display("[%0d] a passing test at divider 2, then a reset of %0d cycles", cycle, length);
      s_divider = 5'd2;
      svc(SVC_RUN, `RES(PASS));
      save_settings;
      @(negedge clk);
      reset_pulse(length, `CPO_BIST_REG_SEED_LO, 32'd1);

      note("a test started at once with the settings at reset");
      reset_settings;
      svc(SVC_REF, 0);
      want_result = ref_signature == 64'd0 ? `RES(PASS) : `RES(SIG_FAIL);
      want_pending = 1'b0;
      want_entered = 1'b1;
      want_complete = 1'b1;
      svc(SVC_START, 0);
      svc(SVC_FINISH, 0);
      svc(SVC_READBACK, 0);

      note("the test of before the reset passes again");
      restore_settings;
      svc(SVC_RUN, `RES(PASS));
    end
  end
endtask

// Reset in one step of a test, then the registers at reset and a test that passes
task automatic reset_in_step(input integer step, input integer length, input [63:0] compare);
  begin
    $display("[%0d] reset of %0d cycles in step %0d, mode %0d", cycle, length, step, s_mode);
    svc(SVC_PREPARE, `RES(PASS));
    svc(SVC_START, 0);
    case (step)
      `CPO_BIST_ST_OFFLINE: wait (mon_req_rise != 64'd0 && cycle > mon_req_rise + 3);
      `CPO_BIST_ST_ENTER: wait (mon_entered && cycle > mon_e0 + 3);
      `CPO_BIST_ST_CHAIN: wait (mon_segment == SEG_CHAIN && mon_seg_strobes > 5);
      `CPO_BIST_ST_LOAD:
      wait (mon_loads == 1 && !mon_in_capture && mon_segment == SEG_LOAD && mon_seg_strobes > 5);
      `CPO_BIST_ST_CAPTURE: wait (mon_loads == 2 && mon_in_capture);
      `CPO_BIST_ST_UNLOAD: wait (mon_segment == SEG_UNLOAD && mon_seg_strobes > 3);
      `CPO_BIST_ST_EXIT: wait (mon_exited && cycle > mon_x0 + 5);
      `CPO_BIST_ST_ONLINE: wait (mon_req_fall != 64'd0);
      default: wait (cycle == mon_start + compare);
    endcase
    @(negedge clk);
    if (step != `CPO_BIST_ST_COMPARE) begin
      apb_expect(`CPO_BIST_REG_STATUS, {24'd0, step[3:0], 4'd1}, 32'h0000_00F1);
      @(negedge clk);
    end
    reset_pulse(length, `CPO_BIST_REG_STATUS, 32'd0);
    expect_reset_values;
    note("the test right after the reset passes");
    svc(SVC_RUN, `RES(PASS));
  end
endtask

task automatic test_reset_in_steps(input integer length);
  reg [63:0] compare;
  integer mode;
  integer step;
  begin
    svc(SVC_BOOT, 0);
    s_settle = 4'd15;
    offline.answer_delay[0] = 12;
    offline.release_delay[0] = 12;
    for (mode = 0; mode < 2; mode = mode + 1) begin
      s_mode = mode == 0 ? `CPO_BIST_MODE_PRPG : `CPO_BIST_MODE_DET;
      s_divider = mode == 0 ? 5'd2 : 5'd1;
      mem.first_latency = 40;
      note("a reference run sets the COMPARE cycle");
      svc(SVC_RUN, `RES(PASS));
      compare = mon_last_strobe + 1 - mon_start;
      for (step = `CPO_BIST_ST_OFFLINE; step <= `CPO_BIST_ST_ONLINE; step = step + 1) begin
        s_base = s_base + 40'h1000;
        reset_in_step(step, length, compare);
      end
    end
  end
endtask

task automatic run_meet_test(output found);
  begin
    found = 1'b1;
    if (test_name == "abort_error_sweep") test_abort_error_sweep;
    else if (test_name == "abort_fetch_timeout_sweep") test_abort_fetch_timeout_sweep;
    else if (test_name == "abort_deny_sweep") test_abort_deny_sweep;
    else if (test_name == "abort_offline_timeout_sweep") test_abort_offline_timeout_sweep;
    else if (test_name == "abort_ack_settle15") test_abort_ack_sweep(4'd15);
    else if (test_name == "abort_ack_settle2") test_abort_ack_sweep(4'd2);
    else if (test_name == "start_clears_records") test_start_clears_records;
    else if (test_name == "reset_after_pass") test_reset_after_pass;
    else if (test_name == "reset_in_steps_short") test_reset_in_steps(1);
    else if (test_name == "reset_in_steps_long") test_reset_in_steps(4);
    else found = 1'b0;
  end
endtask
