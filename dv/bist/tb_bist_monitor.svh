// Test port monitor of the core under test

localparam SEG_ENTER = 0;
localparam SEG_CHAIN = 1;
localparam SEG_LOAD = 2;
localparam SEG_UNLOAD = 3;

// Settings of the running test
reg mon_active;
reg mon_complete;
reg [1:0] mon_core;
reg mon_chain;
reg [1:0] mon_pulses;
reg [3:0] mon_settle;
reg [4:0] mon_divider;
reg [3:0] mon_init;
reg [16:0] mon_length;
reg [24:0] mon_patterns;
reg [63:0] mon_start;

// Edges and figures
reg [63:0] mon_req_rise;
reg [63:0] mon_req_fall;
reg [63:0] mon_answer_rise;
reg [63:0] mon_answer_fall;
reg [63:0] mon_e0;
reg [63:0] mon_x0;
reg [63:0] mon_last_strobe;
reg [63:0] mon_cap_t;
reg [63:0] mon_cap_end;
reg [63:0] mon_chain_end;
reg [63:0] mon_pattern_start;
reg [63:0] mon_pattern_end;
reg [63:0] mon_irq_rise;
integer mon_segment;
integer mon_seg_strobes;
integer mon_loads;
integer mon_stalls;
integer mon_first_wait;
integer mon_enter_gap;
integer mon_exit_resets;
integer mon_requests;
reg mon_in_capture;
reg mon_entered;
reg mon_exited;
reg mon_last_tm;
reg mon_last_se;
reg mon_last_rq;
reg mon_last_answer;
reg mon_last_irq;
reg mon_last_strobe_cycle;
reg [63:0] mon_last_scan_in;

task automatic monitor_arm(input complete);
  begin
    mon_complete = complete;
    mon_core = s_core;
    mon_chain = s_mode == `CPO_BIST_MODE_CHAIN || s_chain_first;
    mon_pulses = s_pulses;
    mon_settle = s_settle;
    mon_divider = s_divider;
    mon_init = (s_mode == `CPO_BIST_MODE_DET) ? s_init : 4'd0;
    mon_length = s_length;
    mon_patterns = (s_mode == `CPO_BIST_MODE_CHAIN || want_result == `CPO_BIST_RES_CHAIN_FAIL) ?
        25'd0 : s_patterns;
    mon_req_rise = 64'd0;
    mon_req_fall = 64'd0;
    mon_answer_rise = 64'd0;
    mon_answer_fall = 64'd0;
    mon_e0 = 64'd0;
    mon_x0 = 64'd0;
    mon_last_strobe = 64'd0;
    mon_cap_t = 64'd0;
    mon_cap_end = 64'd0;
    mon_chain_end = 64'd0;
    mon_pattern_start = 64'd0;
    mon_pattern_end = 64'd0;
    mon_irq_rise = 64'd0;
    mon_segment = SEG_ENTER;
    mon_seg_strobes = 0;
    mon_loads = 0;
    mon_stalls = 0;
    mon_first_wait = 0;
    mon_enter_gap = 0;
    mon_exit_resets = 0;
    mon_requests = 0;
    mon_in_capture = 1'b0;
    mon_entered = 1'b0;
    mon_exited = 1'b0;
    mon_last_tm = 1'b0;
    mon_last_se = 1'b0;
    mon_last_rq = 1'b0;
    mon_last_answer = 1'b0;
    mon_last_irq = irq_o;
    mon_last_strobe_cycle = 1'b0;
    mon_last_scan_in = core_scan_in[s_core*64+:64];
    mon_active = 1'b1;
  end
endtask

// A strobe cycle of a chain test, load or unload
task automatic monitor_strobe;
  integer gap;
  integer expected;
  begin
    gap = cycle - mon_last_strobe;
    if (mon_segment == SEG_ENTER) tb_error("a strobe before the end of the ENTER settle");
    else if (mon_segment == SEG_CHAIN) begin
      if (mon_seg_strobes == 0) begin
        mon_enter_gap = cycle - (mon_e0 + mon_settle + mon_divider - 1);
        if (mon_enter_gap < 0) tb_error("the chain test started inside the ENTER settle");
      end else if (gap != mon_divider) begin
        $display("[%0d] chain test strobes %0d cycles apart at divider %0d", cycle, gap, mon_divider);
        tb_error("chain test strobes not one divider apart");
      end
      mon_seg_strobes = mon_seg_strobes + 1;
      if (mon_seg_strobes == 2 * mon_length + P) begin
        mon_chain_end = cycle;
        mon_segment = SEG_LOAD;
        mon_seg_strobes = 0;
      end
    end else begin
      if (mon_seg_strobes == 0) begin
        if (mon_segment == SEG_UNLOAD) expected = mon_cap_end + mon_divider;
        else if (mon_loads == 0)
          expected = (mon_chain ? mon_chain_end : mon_e0 + mon_settle - 1) +
              (mon_init + 1) * mon_divider;
        else expected = mon_cap_end + (mon_init + 1) * mon_divider;
        if (cycle < expected) begin
          $display("[%0d] first strobe of a load %0d cycles early", cycle, expected - cycle);
          tb_error("a load started before its steps could have run");
        end
        if (mon_segment == SEG_LOAD && mon_loads == 0) begin
          mon_first_wait = cycle - expected;
          mon_pattern_start = cycle - (mon_init + 1) * mon_divider + 1;
        end else mon_stalls = mon_stalls + (cycle - expected);
      end else begin
        if (gap < mon_divider) tb_error("strobes closer than the divider");
        else mon_stalls = mon_stalls + gap - mon_divider;
      end
      mon_seg_strobes = mon_seg_strobes + 1;
      if (mon_complete && mon_seg_strobes > mon_length + P)
        tb_error("a load or unload ran past LENGTH + P strobes");
    end
    mon_last_strobe = cycle;
  end
endtask

// One cycle of a capture, checked against the capture waveform table
task automatic monitor_capture(input scan_en, input clk_en);
  integer offset;
  reg want_scan_en;
  reg want_clk_en;
  begin
    offset = cycle - mon_cap_t;
    want_scan_en = offset > mon_settle + mon_pulses;
    want_clk_en = offset > mon_settle && offset <= mon_settle + mon_pulses;
    if (scan_en !== want_scan_en || clk_en !== want_clk_en) begin
      $display("[%0d] capture cycle t + %0d: scan_en %b clk_en %b, expected %b %b", cycle, offset,
               scan_en, clk_en, want_scan_en, want_clk_en);
      tb_error("the capture waveform differs from the table");
    end
    if (offset == 2 * mon_settle + mon_pulses) begin
      mon_in_capture = 1'b0;
      mon_cap_end = cycle;
      mon_seg_strobes = 0;
      if (mon_loads == mon_patterns) begin
        mon_segment = SEG_UNLOAD;
        mon_pattern_end = cycle;
      end
    end
  end
endtask

// Exit waveform, from X0 on
task automatic monitor_exit(input test_mode, input scan_en, input clk_en, input reset,
                            input request);
  integer offset;
  begin
    offset = cycle - mon_x0;
    if (reset) mon_exit_resets = mon_exit_resets + 1;
    if (offset < 32 && (test_mode !== 1'b0 || scan_en !== 1'b0 || clk_en !== 1'b1 || reset !== 1'b1))
    begin
      $display("[%0d] X0 + %0d: test_mode %b scan_en %b clk_en %b core_reset %b", cycle, offset,
               test_mode, scan_en, clk_en, reset);
      tb_error("the exit waveform differs from the specification");
    end
    if (offset >= 32 && reset !== 1'b0) tb_error("core_reset still high from X0 + 32");
    if (offset == 33 && request !== 1'b0) tb_error("offline_req still high at X0 + 33");
    if (test_mode) tb_error("test mode entered twice in one test");
  end
endtask

always @(posedge clk) begin : port_monitor
  reg tm;
  reg se;
  reg ce;
  reg cr;
  reg rq;
  reg answer;
  if (rst_n && mon_active) begin
    tm = core_test_mode[mon_core];
    se = core_scan_en[mon_core];
    ce = core_clk_en[mon_core];
    cr = core_reset[mon_core];
    rq = offline_req[mon_core];
    answer = offline_ack[mon_core] || offline_deny[mon_core];

    // Offline handshake edges
    if (rq && !mon_last_rq) begin
      mon_req_rise = cycle;
      mon_requests = mon_requests + 1;
      if (mon_requests == 1 && (cycle < mon_start + 1 || cycle > mon_start + 3)) begin
        $display("[%0d] offline_req rose %0d cycles after the start", cycle, cycle - mon_start);
        tb_error("offline_req did not rise 1 to 3 cycles after the start");
      end
    end
    if (!rq && mon_last_rq) mon_req_fall = cycle;
    if (answer && !mon_last_answer) mon_answer_rise = cycle;
    if (!answer && mon_last_answer) mon_answer_fall = cycle;
    if (irq_o && !mon_last_irq && mon_irq_rise == 64'd0) mon_irq_rise = cycle;

    // Entry
    if (tm && !mon_last_tm && !mon_exited) begin
      mon_e0 = cycle;
      mon_entered = 1'b1;
      mon_segment = mon_chain ? SEG_CHAIN : SEG_LOAD;
      mon_seg_strobes = 0;
      if (se !== 1'b1 || ce !== 1'b0) tb_error("ENTER: scan_en and clk_en did not change with test_mode");
      if (!offline_ack[mon_core] || cycle < mon_answer_rise + 1 || cycle > mon_answer_rise + 3) begin
        $display("[%0d] E0 %0d cycles after the ack rose", cycle, cycle - mon_answer_rise);
        tb_error("E0 is not 1 to 3 cycles after the ack is seen");
      end
    end

    // Steps in test mode
    if (tm && mon_entered && !mon_exited) begin
      if (cycle < mon_e0 + mon_settle && ce) tb_error("the clock ran inside the ENTER settle");
      if (!mon_in_capture && !se && mon_last_se) begin
        if (mon_last_strobe != cycle - 1) tb_error("a capture did not follow a strobe cycle");
        if (mon_segment != SEG_LOAD) tb_error("a capture outside a load");
        if (mon_complete && mon_seg_strobes != mon_length + P) begin
          $display("[%0d] load of %0d strobes, expected %0d", cycle, mon_seg_strobes,
                   mon_length + P);
          tb_error("a load has the wrong number of strobes");
        end
        mon_cap_t = cycle - 1;
        mon_in_capture = 1'b1;
        mon_loads = mon_loads + 1;
      end
      if (mon_in_capture) monitor_capture(se, ce);
      else if (se && ce) monitor_strobe;
      else if (!se) tb_error("scan_en low outside a capture");
      if (cr) tb_error("core_reset high in test mode");

      // The scan-in register moves only at the end of a strobe cycle
      if (core_scan_in[mon_core*64+:64] !== mon_last_scan_in && !mon_last_strobe_cycle) begin
        $display("[%0d] scan_in of core %0d changed from %h to %h after a cycle without a strobe",
                 cycle, mon_core, mon_last_scan_in, core_scan_in[mon_core*64+:64]);
        tb_error("the scan-in register moved without a strobe");
      end
    end

    // Exit
    if (!tm && mon_last_tm) begin
      mon_x0 = cycle;
      mon_exited = 1'b1;
      if (mon_complete && mon_patterns != 0 &&
          (mon_segment != SEG_UNLOAD || mon_seg_strobes != mon_length + P)) begin
        $display("[%0d] exit after %0d strobes of segment %0d", cycle, mon_seg_strobes,
                 mon_segment);
        tb_error("the unload was cut short or missing");
      end
    end
    if (mon_exited) monitor_exit(tm, se, ce, cr, rq);

    mon_last_tm = tm;
    mon_last_se = se;
    mon_last_rq = rq;
    mon_last_answer = answer;
    mon_last_irq = irq_o;
    mon_last_strobe_cycle = tm && se && ce;
    mon_last_scan_in = core_scan_in[mon_core*64+:64];
  end
end
