// Epoch, stream, rollback and comparator tests, included in tb_tests.svh

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Lines the cores' own programs never touch
`define TB_SCRIPT_LINES (`TB_MEM_BASE + 40'h8000)

// Throughput counters of pair 0, sampled in mid-cycle
reg stream_watch;
integer stream_cycles;
integer stream_offered;
integer stream_taken;
integer stream_stalls;
integer stream_full;
integer stream_released;
integer stream_busy;
integer stream_busy_beats;
integer stream_bubbles;
integer stream_run_commits;
integer stream_last_commits;
integer stream_open_max;
reg stream_run;

// Fabric write order of pair 0 around device writes
reg order_watch;
integer order_normal_open;
integer order_device_open;
integer order_device_writes;
integer order_errors;
integer order_passed;
reg [6:0] order_id[0:1023];
reg order_done[0:1023];
integer order_head;
integer order_tail;

// Directed accesses the primary of pair 0 made with their own IDs
integer script_writes;
integer script_reads;

initial begin
  stream_watch = 1'b0;
  stream_run = 1'b0;
  order_watch = 1'b0;
  script_writes = 0;
  script_reads = 0;
end

always @(posedge clk) begin : script_monitor
  if (rst_n && s_axi_awvalid[0] && s_axi_awready[0] && s_axi_awid[5:0] >= 6'd1 &&
      s_axi_awid[5:0] <= 6'd4)
    script_writes = script_writes + 1;
  if (rst_n && s_axi_arvalid[0] && s_axi_arready[0] &&
      (s_axi_arid[5:0] == 6'd5 || s_axi_arid[5:0] == 6'd6))
    script_reads = script_reads + 1;
end

always @(negedge clk) begin : stream_monitor
  reg fabric_beat;
  reg remain;
  if (stream_watch) begin
    stream_cycles = stream_cycles + 1;
    if (pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_commit > stream_open_max)
      stream_open_max = pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_commit;

    // Primary side, where a stall only counts while lines are free
    if (s_axi_wvalid[0]) begin
      if (s_axi_wready[0]) begin
        stream_offered = stream_offered + 1;
        stream_taken = stream_taken + 1;
      end else if (pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_head >= 250)
        stream_full = stream_full + 1;
      else begin
        stream_offered = stream_offered + 1;
        stream_stalls = stream_stalls + 1;
        if (stream_stalls <= 8)
          $display("[%0d] primary W beat not taken, last release in cycle %0d, drain_req %b, AW %b/%b",
                   cycle, release_cycle[0], core_drain_req[1:0], s_axi_awvalid[0], s_axi_awready[0]);
      end
    end

    // Fabric side, counted from the first beat of a drain run while committed beats remain
    fabric_beat = m_axi_wvalid[0] && m_axi_wready[0];
    if (fabric_beat) stream_released = stream_released + 1;
    remain = pair_slot[0].ref_model.ln_head < pair_slot[0].ref_model.ln_commit;
    if (!remain) stream_run = 1'b0;
    else begin
      if (pair_slot[0].ref_model.commits != stream_last_commits)
        stream_run_commits = stream_run_commits + 1;
      if (fabric_beat) stream_run = 1'b1;
      if (stream_run && m_axi_wready[0]) begin
        stream_busy = stream_busy + 1;
        if (fabric_beat) stream_busy_beats = stream_busy_beats + 1;
        else begin
          stream_bubbles = stream_bubbles + 1;
          if (stream_bubbles <= 8)
            $display("[%0d] fabric W idle with committed beats left, WVALID %b WREADY %b",
                     cycle, m_axi_wvalid[0], m_axi_wready[0]);
        end
      end
    end
    stream_last_commits = pair_slot[0].ref_model.commits;
  end
end

always @(posedge clk) begin : order_monitor
  integer index;
  reg found;
  if (order_watch && rst_n) begin
    if (m_axi_bvalid[0] && m_axi_bready[0]) begin
      if (m_axi_bid[6:0] == {1'b0, `TB_DEV_WID}) order_device_open = order_device_open - 1;
      else order_normal_open = order_normal_open - 1;

      // Count responses that pass an older write of another ID
      found = 1'b0;
      for (index = order_head; index < order_tail && !found; index = index + 1)
        if (!order_done[index%1024] && order_id[index%1024] == m_axi_bid[6:0]) begin
          found = 1'b1;
          order_done[index%1024] = 1'b1;
          if (index != order_head) order_passed = order_passed + 1;
        end
      while (order_head < order_tail && order_done[order_head%1024]) order_head = order_head + 1;
    end
    if (m_axi_awvalid[0] && m_axi_awready[0]) begin
      order_id[order_tail%1024] = m_axi_awid[6:0];
      order_done[order_tail%1024] = 1'b0;
      order_tail = order_tail + 1;
    end
    if (m_axi_awvalid[0] && m_axi_awready[0]) begin
      if (m_axi_awaddr[39:0] >= `TB_DEV_BASE && m_axi_awaddr[39:0] < `TB_DEV_BASE + `TB_DEV_BYTES)
      begin
        order_device_writes = order_device_writes + 1;
        if (in_lock[0] && order_normal_open != 0) begin
          $display("[%0d] device write %h left with %0d older lines still without B", cycle,
                   m_axi_awaddr[39:0], order_normal_open);
          order_errors = order_errors + 1;
        end
        order_device_open = order_device_open + 1;
      end else begin
        if (in_lock[0] && order_device_open != 0) begin
          $display("[%0d] line %h left before the older device write had its B", cycle,
                   m_axi_awaddr[39:0]);
          order_errors = order_errors + 1;
        end
        order_normal_open = order_normal_open + 1;
      end
    end
  end
end

task automatic stream_reset;
  begin
    stream_cycles = 0;
    stream_offered = 0;
    stream_taken = 0;
    stream_stalls = 0;
    stream_full = 0;
    stream_released = 0;
    stream_busy = 0;
    stream_busy_beats = 0;
    stream_bubbles = 0;
    stream_run_commits = 0;
    stream_open_max = 0;
    stream_last_commits = pair_slot[0].ref_model.commits;
    stream_run = 1'b0;
  end
endtask

// First instruction count that neither core of a pair has decoded yet
function automatic [63:0] script_start_count(input integer pair);
  reg [63:0] count;
  begin
    count = core_spec(pair * 2);
    if (core_spec(pair * 2 + 1) > count) count = core_spec(pair * 2 + 1);
    script_start_count = count + 64'd64;
  end
endfunction

task automatic pair_script_entry(input integer pair, input integer index, input [3:0] kind,
                                 input [39:0] addr, input [6:0] id);
  begin
    core_script_entry(pair * 2, index, kind, addr, id);
    core_script_entry(pair * 2 + 1, index, kind, addr, id);
  end
endtask

task automatic pair_script_start(input integer pair, input integer length, input repeat_script);
  reg [63:0] base;
  begin
    @(negedge clk);
    base = script_start_count(pair);
    core_script_start(pair * 2, base, length, repeat_script);
    core_script_start(pair * 2 + 1, base, length, repeat_script);
  end
endtask

// Measure and judge the gate's throughput over a window
task automatic stream_measure(input integer window, input integer watermark_lines,
                              input check_primary);
  reg [31:0] ckpt_before;
  reg [31:0] ckpt_after;
  integer commits_before;
  integer commits;
  integer permille;
  reg [63:0] hold_start;
  reg [8*128-1:0] text;
  begin
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), ckpt_before);
    commits_before = pair_slot[0].ref_model.commits;
    @(negedge clk);
    stream_reset();
    stream_watch = 1'b1;

    // Hold the fabric's write channels from a commit until the next checkpoint starts, so that
    // the next commit comes while the drain still runs. Reads stay open, because a load that
    // waits on a held read stops the core before the open epoch reaches the watermark.
    // Cycles in which the fabric is not ready do not count.
    while (pair_slot[0].ref_model.commits == commits_before && stream_cycles < window / 2)
      @(posedge clk);
    note("holding the fabric's writes until the next checkpoint starts");
    pair_slot[0].mem.write_stall = 1'b1;
    hold_start = cycle;
    while (!core_drain_req[0] && cycle - hold_start < 1500) @(posedge clk);
    pair_slot[0].mem.write_stall = 1'b0;
    $sformat(text, "fabric ready again after %0d cycles, open lines at most %0d so far",
             cycle - hold_start, stream_open_max);
    note(text);
    if (!core_drain_req[0])
      tb_error("no checkpoint started in 1500 cycles while the fabric was held");
    run_cycles(window - stream_cycles);
    @(negedge clk);
    stream_watch = 1'b0;
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), ckpt_after);
    commits = pair_slot[0].ref_model.commits - commits_before;
    $sformat(text, "window %0d cycles, %0d checkpoints committed (%0d seen by the reference model)",
             stream_cycles, ckpt_after - ckpt_before, commits);
    note(text);
    permille = (stream_offered == 0) ? 0 : stream_taken * 1000 / stream_offered;
    $sformat(text, "primary W: %0d beats taken in %0d cycles offered (%0d.%03d a cycle), %0d stalls",
             stream_taken, stream_offered, permille / 1000, permille % 1000, stream_stalls);
    note(text);
    $sformat(text, "primary W: %0d cycles with the gate full, %0d.%03d beats a window cycle",
             stream_full, stream_taken / stream_cycles, (stream_taken * 1000 / stream_cycles) % 1000);
    note(text);
    permille = (stream_busy == 0) ? 0 : stream_busy_beats * 1000 / stream_busy;
    $sformat(text, "fabric W: %0d beats in %0d cycles with committed beats left (%0d.%03d a cycle), %0d bubbles",
             stream_busy_beats, stream_busy, permille / 1000, permille % 1000, stream_bubbles);
    note(text);
    $sformat(text, "fabric W: %0d commits with committed beats left, %0d beats in the window (%0d.%03d a window cycle)",
             stream_run_commits, stream_released, stream_released / stream_cycles,
             (stream_released * 1000 / stream_cycles) % 1000);
    note(text);
    $sformat(text, "open epoch: at most %0d lines, watermark %0d lines, limit with the 80-line reserve %0d",
             stream_open_max, watermark_lines, watermark_lines + 80);
    note(text);
    if (stream_open_max > watermark_lines + 80)
      tb_error("the open epoch grew past the watermark and its reserve");
    if (ckpt_after - ckpt_before < 3 || commits < 3)
      tb_error("fewer than three epoch changes fell inside the measured window");
    if (stream_offered < window / 4) tb_error("the primary offered too few W beats to measure");
    if (stream_busy < window / 4) tb_error("the fabric drained too few beats to measure");
    if (stream_run_commits == 0) tb_error("no commit came while committed beats were left");
    if (check_primary && stream_stalls != 0)
      tb_error("the gate took less than one W beat a cycle from the primary");
    if (stream_bubbles != 0) tb_error("the gate released less than one W beat a cycle to the fabric");
  end
endtask

// A locked pair streams full lines with the fabric always ready
task automatic test_stream(input integer skew, input forward);
  integer index;
  reg [39:0] line;
  begin
    setup_boot(0);
    fabric_fast(0, 1'b0);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd25);
    enter_lock(0, skew, 64, 256);

    // Full-line stores over 256 lines, with a load of the line written two entries back
    for (index = 0; index < 256; index = index + 1) begin
      line = `TB_MEM_BASE + index * 64;
      if (forward && index % 4 == 3)
        pair_script_entry(0, index, `TB_K_LD, `TB_MEM_BASE + (index - 2) * 64 + 8, 7'd0);
      else pair_script_entry(0, index, `TB_K_STL, line, 7'd0);
    end
    pair_script_start(0, 256, 1'b1);
    note(forward ? "streaming full-line stores with loads of recent lines" :
         "streaming full-line stores");
    run_cycles(1500);
    // WATERMARK 25 of the 176-line open limit is 44 lines
    stream_measure(6000, 44, 1'b1);
  end
endtask

// Wait for the next rollback, or report a masked fault
task automatic wait_rollback(input [31:0] old_count, input integer limit, output recovered);
  reg [63:0] start;
  reg [31:0] count;
  begin
    start = cycle;
    recovered = 1'b0;
    count = old_count;
    while (!recovered && cycle - start < limit && fault_o !== `CPO_FAULT_FATAL) begin
      repeat (16) @(posedge clk);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
      if (count != old_count) recovered = 1'b1;
    end
  end
endtask

// Every kind of divergence the core model can make, each on one core
task automatic test_diverge_kinds;
  integer entry;
  integer entries;
  integer attempt;
  integer core;
  reg [4:0] kind;
  reg [9:0] word;
  reg [5:0] bit_index;
  reg [1:0] select;
  reg maskable;
  reg recovered;
  reg [31:0] count;
  reg [31:0] value;
  reg [31:0] old_time;
  reg [8*40-1:0] name;
  reg [8*128-1:0] text;
  integer failures;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd110, 10'd30, 10'd10, 10'd10);
    core_program(1, 10'd110, 10'd40, 10'd110, 10'd30, 10'd10, 10'd10);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    enter_lock(0, 4, 128, 1024);
    failures = 0;
    entries = 21;
    for (entry = 0; entry < entries; entry = entry + 1) begin
      select = `TB_SEL_ANY;
      word = 10'd0;
      bit_index = 6'd3;
      maskable = 1'b0;
      case (entry)
        0: begin
          name = "register write data";
          core = 1;
          kind = `TB_INJ_REG;
          word = 10'd6;
          maskable = 1'b1;
        end
        1: begin
          name = "register write data";
          core = 0;
          kind = `TB_INJ_REG;
          word = 10'd6;
          maskable = 1'b1;
        end
        2: begin
          name = "PC";
          core = 1;
          kind = `TB_INJ_PC;
          bit_index = 6'd5;
        end
        3: begin
          name = "PC";
          core = 0;
          kind = `TB_INJ_PC;
          bit_index = 6'd6;
        end
        4: begin
          name = "store address";
          core = 0;
          kind = `TB_INJ_AW;
          select = `TB_SEL_NORMAL;
        end
        5: begin
          name = "store address";
          core = 1;
          kind = `TB_INJ_AW;
          select = `TB_SEL_NORMAL;
        end
        6: begin
          name = "store data";
          core = 0;
          kind = `TB_INJ_W;
          select = `TB_SEL_NORMAL;
        end
        7: begin
          name = "store data";
          core = 1;
          kind = `TB_INJ_W;
          select = `TB_SEL_NORMAL;
        end
        8: begin
          name = "load address";
          core = 0;
          kind = `TB_INJ_AR;
          select = `TB_SEL_NORMAL;
        end
        9: begin
          name = "load address";
          core = 1;
          kind = `TB_INJ_AR;
          select = `TB_SEL_NORMAL;
        end
        10: begin
          name = "device write address";
          core = 0;
          kind = `TB_INJ_AW;
          select = `TB_SEL_DEVICE;
        end
        11: begin
          name = "device read address";
          core = 0;
          kind = `TB_INJ_AR;
          select = `TB_SEL_DEVICE;
        end
        12: begin
          name = "device write data";
          core = 1;
          kind = `TB_INJ_W;
          select = `TB_SEL_DEVICE;
        end
        13: begin
          name = "device read address";
          core = 1;
          kind = `TB_INJ_AR;
          select = `TB_SEL_DEVICE;
        end
        14: begin
          name = "retire write data";
          core = 1;
          kind = `TB_INJ_RETIRE;
        end
        15: begin
          name = "retire PC";
          core = 0;
          kind = `TB_INJ_RET_FIELD;
          word = 10'd0;
        end
        16: begin
          name = "retire instruction";
          core = 1;
          kind = `TB_INJ_RET_FIELD;
          word = 10'd1;
        end
        17: begin
          name = "retire destination";
          core = 0;
          kind = `TB_INJ_RET_FIELD;
          word = 10'd2;
        end
        18: begin
          name = "retire write enable";
          core = 1;
          kind = `TB_INJ_RET_FIELD;
          word = 10'd3;
        end
        19: begin
          name = "state word";
          core = 1;
          kind = `TB_INJ_STATE;
          word = 10'd100;
        end
        default: begin
          name = "state readback";
          core = 0;
          kind = `TB_INJ_ST_RDATA;
          word = 10'd110;
        end
      endcase
      recovered = 1'b0;
      for (attempt = 0; attempt < 4 && !recovered; attempt = attempt + 1) begin
        run_cycles(600);
        reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
        reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), old_time);
        $sformat(text, "diverging the %0s of core %0d, attempt %0d", name, core, attempt);
        note(text);
        core_inject_select(core, kind, cycle + 64'd20, word + attempt, bit_index + attempt, select);
        wait_injection(core, 60000);
        wait_rollback(count, 30000, recovered);
        core_disarm(core);
        if (!recovered && !maskable) attempt = 4;
        else if (!recovered) note("the flipped value was overwritten before use, trying again");
      end
      if (fault_o === `CPO_FAULT_FATAL) begin
        reg_read(pair_reg(0, `CPO_REG_FAULT_CAUSE), value);
        $sformat(text, "the %0s divergence ended in fault, FAULT_CAUSE 0x%08h", name, value);
        note(text);
        failures = failures + 1;
        wait_mode(0, `CPO_MODE_FAULT, 20000);
        clear_fault(0);
        enter_lock(0, 4, 128, 1024);
      end else if (!recovered) begin
        $sformat(text, "the %0s divergence was never rolled back", name);
        note(text);
        failures = failures + 1;
      end else begin
        wait_mode(0, `CPO_MODE_LOCK, 100000);
        reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), value);
        if (value == old_time) note("rolled back after a checkpoint compare");
        else begin
          reg_read(pair_reg(0, `CPO_REG_MISMATCH_LANE), value);
          $sformat(text, "rolled back after a comparator mismatch, MISMATCH_LANE 0x%03h", value);
          note(text);
        end
      end
    end
    if (failures != 0) tb_error("a divergence was not recovered by a rollback");
    run_cycles(3000);
    expect_no_fault(0);
  end
endtask

// A request that only one core of the pair makes, then the rollback time
task automatic test_rollback_one_sided(input integer core);
  integer iteration;
  integer overhead;
  integer worst;
  reg [31:0] count;
  reg [31:0] flag_time;
  reg [31:0] status;
  reg [63:0] done_cycle;
  reg [8*128-1:0] text;
  integer words;
  begin
    words = 64;
    worst = 0;
    setup_boot(0);

    // Fabric reads take at least 8 cycles, so no response to the extra read reaches the
    // checker through the delay line before the mismatch cuts it off
    fabric_timing(0, 10'd750, 8, 24);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    enter_lock(0, 6, words, 65536);
    for (iteration = 0; iteration < 3; iteration = iteration + 1) begin
      run_cycles(1500);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
      $sformat(text, "core %0d issues a read the other core never makes", core);
      note(text);
      core_inject(core, `TB_INJ_EXTRA_AR, cycle + 64'd20, 10'd0, 6'd0, 1'b0);
      wait_injection(core, 10000);
      wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count, 20000, count);
      reg_read(pair_reg(0, `CPO_REG_STATUS), status);
      if (status[1:0] == `CPO_MODE_FAULT) fail("the one-sided request ended in fault");
      wait_mode(0, `CPO_MODE_LOCK, 100000);
      reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), flag_time);
      done_cycle = release_after(0, {32'd0, flag_time});
      overhead = (done_cycle - flag_time) - waits_between(0, flag_time, done_cycle);
      if (overhead > worst) worst = overhead;
      $sformat(text, "request in cycle %0d, mismatch in cycle %0d, release in cycle %0d, waits %0d, overhead %0d, limit %0d",
               core_inj_cycle(core), flag_time, done_cycle, waits_between(0, flag_time, done_cycle),
               overhead, words + 64);
      note(text);
      if (done_cycle == 64'hFFFF_FFFF_FFFF_FFFF) tb_error("no release followed the rollback");
      if (overhead > words + 64) tb_error("rollback took longer than N + 64 cycles beyond waits");
    end
    $sformat(text, "worst rollback overhead %0d cycles, limit %0d", worst, words + 64);
    note(text);
    run_cycles(2000);
    expect_no_fault(0);
  end
endtask

// The checker lets an R beat in the middle of a burst pass with RREADY low
task automatic test_mismatch_rready_burst;
  integer iteration;
  reg [31:0] count;
  reg [31:0] status;
  reg [31:0] lanes;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    enter_lock(0, 2, 64, 1024);
    for (iteration = 0; iteration < 4; iteration = iteration + 1) begin
      run_cycles(600);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
      note("dropping RREADY of the checker on a beat before RLAST");
      core_inject_select(1, `TB_INJ_RREADY, cycle + 64'd20, 10'd0, 6'd0, `TB_SEL_MID_BURST);
      wait_injection(1, 20000);
      wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count, 20000, count);
      reg_read(pair_reg(0, `CPO_REG_MISMATCH_LANE), lanes);
      repeat (2000) @(posedge clk);
      reg_read(pair_reg(0, `CPO_REG_STATUS), status);
      $sformat(text, "MISMATCH_LANE 0x%03h, STATUS 0x%08h after the rollback", lanes, status);
      note(text);
      if (status[1:0] == `CPO_MODE_FAULT) begin
        reg_read(pair_reg(0, `CPO_REG_FAULT_CAUSE), status);
        $sformat(text, "the rollback ended in fault, FAULT_CAUSE 0x%08h", status);
        note(text);
        core_report(1);
        fail("the checker's unanswered read was not completed by the rollback");
      end
      wait_mode(0, `CPO_MODE_LOCK, 100000);
    end
    expect_no_fault(0);
  end
endtask

// Versions of one line from several IDs across epochs, with reads in between
task automatic test_forward_versions;
  integer group;
  integer index;
  reg [39:0] x_line;
  reg [39:0] y_line;
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    enter_lock(0, 3, 64, 256);

    // The review case on a line of its own, then 14 groups over 8 lines
    x_line = `TB_SCRIPT_LINES + 40'h1000;
    pair_script_entry(0, 0, `TB_K_ST, x_line, 7'h41);
    pair_script_entry(0, 1, `TB_K_LD, x_line, 7'h45);
    pair_script_entry(0, 2, `TB_K_ST, x_line, 7'h42);
    pair_script_entry(0, 3, `TB_K_LD, x_line, 7'h45);
    pair_script_entry(0, 4, `TB_K_ST, x_line, 7'h41);
    pair_script_entry(0, 5, `TB_K_LD, x_line, 7'h45);
    for (index = 6; index < 16; index = index + 1)
      pair_script_entry(0, index, `TB_K_ALU, 40'd0, 7'd0);
    for (group = 1; group < 15; group = group + 1) begin
      x_line = `TB_SCRIPT_LINES + (group % 8) * 64;
      y_line = `TB_SCRIPT_LINES + 40'h800 + (group % 8) * 64;
      index = group * 16;
      pair_script_entry(0, index + 0, `TB_K_ST, x_line, 7'h41);
      pair_script_entry(0, index + 1, `TB_K_LD, x_line, 7'h45);
      pair_script_entry(0, index + 2, `TB_K_ST, x_line, 7'h42);
      pair_script_entry(0, index + 3, `TB_K_LD, x_line, 7'h45);
      pair_script_entry(0, index + 4, `TB_K_ST, x_line, 7'h41);
      pair_script_entry(0, index + 5, `TB_K_LD, x_line, 7'h45);
      pair_script_entry(0, index + 6, `TB_K_ST, x_line + 8, 7'h41);
      pair_script_entry(0, index + 7, `TB_K_ST, y_line, 7'h41);
      pair_script_entry(0, index + 8, `TB_K_ST, x_line + 8, 7'h42);
      pair_script_entry(0, index + 9, `TB_K_LD, x_line + 8, 7'h46);
      pair_script_entry(0, index + 10, `TB_K_STL, x_line, 7'h43);
      pair_script_entry(0, index + 11, `TB_K_ST, y_line, 7'h42);
      pair_script_entry(0, index + 12, `TB_K_ST, x_line, 7'h41);
      pair_script_entry(0, index + 13, `TB_K_LD, x_line, 7'h46);
      pair_script_entry(0, index + 14, `TB_K_LDL, x_line, 7'h46);
      pair_script_entry(0, index + 15, `TB_K_ALU, 40'd0, 7'd0);
    end
    pair_script_start(0, 240, 1'b0);
    note("writing versions of one line from IDs 1, 2 and 3 with reads in between");
    run_cycles(4000);
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), data);
    $sformat(text, "%0d checkpoints, %0d reads checked by the reference model", data,
             pair_slot[0].ref_model.reads_checked);
    note(text);

    // Repeat the groups so that versions meet checkpoints at other points
    for (index = 0; index < 16; index = index + 1)
      pair_script_entry(0, index, `TB_K_ALU, 40'd0, 7'd0);
    pair_script_start(0, 240, 1'b1);
    run_cycles(8000);
    if (data < 32'd2) tb_error("too few checkpoints fell among the versions");
    $sformat(text, "%0d directed writes and %0d directed reads at the primary", script_writes,
             script_reads);
    note(text);
    if (script_writes < 200 || script_reads < 100) tb_error("the directed accesses did not run");
    expect_no_fault(0);
  end
endtask

// Writes of several IDs with a reordering fabric, and a device GO after its data
task automatic test_cross_id_order;
  integer group;
  integer index;
  reg [39:0] data_line;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    order_normal_open = 0;
    order_device_open = 0;
    order_device_writes = 0;
    order_errors = 0;
    order_passed = 0;
    order_head = 0;
    order_tail = 0;
    order_watch = 1'b1;

    // Split mode: full lines from IDs 1 to 4 over shared lines, passed through as they are
    for (index = 0; index < 64; index = index + 1)
      core_script_entry(0, index, (index % 8 == 7) ? `TB_K_ALU : `TB_K_STL,
                        `TB_SCRIPT_LINES + (index % 5) * 64, 7'h41 + index % 4);
    @(negedge clk);
    core_script_start(0, core_spec(0) + 64'd64, 64, 1'b1);
    note("split mode: stores from four IDs to shared lines");
    run_cycles(4000);
    core_script_start(0, 64'd0, 0, 1'b0);
    run_cycles(500);
    $sformat(text, "%0d directed writes, %0d write responses passed an older write of another ID",
             script_writes, order_passed);
    note(text);
    if (script_writes < 100) tb_error("the directed writes did not run");
    if (order_passed == 0) tb_error("the fabric completed no write out of order");

    // Lock mode: DATA lines, then a GO device write
    enter_lock(0, 5, 64, 1024);
    for (group = 0; group < 8; group = group + 1) begin
      data_line = `TB_SCRIPT_LINES + 40'h400 + group * 64;
      index = group * 8;
      pair_script_entry(0, index + 0, `TB_K_STL, data_line, 7'h43);
      pair_script_entry(0, index + 1, `TB_K_ST, data_line + 40'h200, 7'h44);
      pair_script_entry(0, index + 2, `TB_K_STL, data_line + 40'h40, 7'h41);
      pair_script_entry(0, index + 3, `TB_K_DST, `TB_DEV_BASE + 40'h10, 7'd0);
      pair_script_entry(0, index + 4, `TB_K_ALU, 40'd0, 7'd0);
      pair_script_entry(0, index + 5, `TB_K_ST, data_line + 40'h208, 7'h42);
      pair_script_entry(0, index + 6, `TB_K_ALU, 40'd0, 7'd0);
      pair_script_entry(0, index + 7, `TB_K_ALU, 40'd0, 7'd0);
    end
    pair_script_start(0, 64, 1'b1);
    note("lock mode: DATA lines from several IDs, each followed by a GO device write");
    run_cycles(10000);
    $sformat(text, "%0d device writes reached the fabric, %0d left out of order", order_device_writes,
             order_errors);
    note(text);
    if (order_device_writes < 8) tb_error("too few GO writes reached the fabric");
    if (script_writes < 400) tb_error("the directed DATA writes did not run");
    if (order_errors != 0) tb_error("a device write passed an older line, or a line passed it");
    expect_no_fault(0);
  end
endtask

// Run the test named by test_name if it belongs here
task automatic run_epoch_test(output reg found);
  integer argument;
  begin
    // Each test task keeps one call site
    found = 1'b1;
    argument = (test_name == "stream_skew16") ? 16 : (test_name == "stream_forward") ? 2 :
        (test_name == "rollback_primary_only") ? 0 : 1;
    if (test_name == "stream_skew1" || test_name == "stream_skew16" ||
        test_name == "stream_forward")
      test_stream(argument, test_name == "stream_forward");
    else if (test_name == "rollback_checker_only" || test_name == "rollback_primary_only")
      test_rollback_one_sided(argument);
    else if (test_name == "diverge_kinds") test_diverge_kinds();
    else if (test_name == "mismatch_rready_burst") test_mismatch_rready_burst();
    else if (test_name == "forward_versions") test_forward_versions();
    else if (test_name == "cross_id_order") test_cross_id_order();
    else found = 1'b0;
  end
endtask
