// Refused reads, drained-checker compare, device reads after an exit and resets in lock

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define MENDS_ODD_ID 6'd59
`define MENDS_NORMAL_ID 6'd58
`define MENDS_QUIET_BASE (`TB_MEM_BASE + 40'h8000)

// Arm a probe read on one core
task automatic mends_probe(input integer core, input integer index, input [63:0] at, input [5:0] id,
                           input [39:0] addr, input [7:0] len, input [2:0] size, input lock);
  case (core)
    0: core_slot[0].core.probe_arm(index, at, id, addr, len, size, lock);
    1: core_slot[1].core.probe_arm(index, at, id, addr, len, size, lock);
    2: core_slot[2].core.probe_arm(index, at, id, addr, len, size, lock);
    default: core_slot[3].core.probe_arm(index, at, id, addr, len, size, lock);
  endcase
endtask

// Outcome of a probe read: AR cycle, last beat cycle, beats, SLVERR beats, other bad responses,
// misplaced RLAST, first beat and the OR of every beat
task automatic mends_probe_result(input integer core, input integer index, output [63:0] taken,
                                  output [63:0] done_at, output integer beats,
                                  output integer slverr, output integer other,
                                  output integer last_bad, output [127:0] first,
                                  output [127:0] any_bits);
  integer beat;
  begin
    case (core)
      0: begin
        taken = core_slot[0].core.probe_taken[index];
        done_at = core_slot[0].core.probe_done_at[index];
        beats = core_slot[0].core.probe_beats[index];
        slverr = core_slot[0].core.probe_slverr[index];
        other = core_slot[0].core.probe_other_resp[index];
        last_bad = core_slot[0].core.probe_last_bad[index];
      end
      default: begin
        taken = core_slot[2].core.probe_taken[index];
        done_at = core_slot[2].core.probe_done_at[index];
        beats = core_slot[2].core.probe_beats[index];
        slverr = core_slot[2].core.probe_slverr[index];
        other = core_slot[2].core.probe_other_resp[index];
        last_bad = core_slot[2].core.probe_last_bad[index];
      end
    endcase
    any_bits = 128'd0;
    for (beat = 0; beat < 4; beat = beat + 1) begin
      if (core == 0) begin
        if (beat == 0) first = core_slot[0].core.probe_data[index*4];
        any_bits = any_bits | core_slot[0].core.probe_data[index*4+beat];
      end else begin
        if (beat == 0) first = core_slot[2].core.probe_data[index*4];
        any_bits = any_bits | core_slot[2].core.probe_data[index*4+beat];
      end
    end
  end
endtask

// Wait for a primary's probe to finish
task automatic mends_probe_wait(input integer core, input integer index, input integer limit,
                                output reg done);
  reg [63:0] start;
  begin
    start = cycle;
    done = 1'b0;
    while (!done && cycle - start < limit) begin
      @(posedge clk);
      done = (core == 0) ? core_slot[0].core.probe_done_at[index] != 64'hFFFF_FFFF_FFFF_FFFF :
          core_slot[2].core.probe_done_at[index] != 64'hFFFF_FFFF_FFFF_FFFF;
    end
  end
endtask

// Check a read the gate must refuse
task automatic mends_expect_refused(input integer core, input integer index, input [7:0] len,
                                    input [8*40-1:0] label);
  reg [63:0] taken;
  reg [63:0] done_at;
  integer beats;
  integer slverr;
  integer other;
  integer last_bad;
  reg [127:0] first;
  reg [127:0] any_bits;
  reg [8*160-1:0] text;
  begin
    mends_probe_result(core, index, taken, done_at, beats, slverr, other, last_bad, first, any_bits);
    $sformat(text, "%0s: AR taken %0d, last beat %0d, %0d beats, %0d SLVERR, data %0s", label, taken,
             done_at, beats, slverr, any_bits == 128'd0 ? "zero" : "not zero");
    note(text);
    if (done_at == 64'hFFFF_FFFF_FFFF_FFFF) tb_error("a refused read got no last beat");
    else if (beats != len + 1 || slverr != len + 1 || other != 0 || last_bad != 0)
      tb_error("a refused read did not get AxLEN + 1 SLVERR beats with RLAST on the last");
    else if (any_bits != 128'd0) tb_error("a refused read returned data other than zero");
  end
endtask

// Check a normal read of the quiet region, which no program writes
task automatic mends_expect_served(input integer core, input integer index, input [39:0] addr,
                                   input [8*40-1:0] label);
  reg [63:0] taken;
  reg [63:0] done_at;
  integer beats;
  integer slverr;
  integer other;
  integer last_bad;
  reg [127:0] first;
  reg [127:0] any_bits;
  reg [127:0] expected;
  reg [8*160-1:0] text;
  begin
    mends_probe_result(core, index, taken, done_at, beats, slverr, other, last_bad, first, any_bits);
    expected = (core == 0) ? pair_slot[0].mem.mem[addr[15:4]] : pair_slot[1].mem.mem[addr[15:4]];
    $sformat(text, "%0s: AR taken %0d, last beat %0d, %0d beats, %0d SLVERR", label, taken, done_at,
             beats, slverr);
    note(text);
    if (taken == 64'hFFFF_FFFF_FFFF_FFFF) note("the normal read was never issued, because a flush dropped it first");
    else if (done_at == 64'hFFFF_FFFF_FFFF_FFFF) tb_error("a normal read got no last beat");
    else if (beats != 1 || slverr != 0 || other != 0 || last_bad != 0)
      tb_error("a normal read was not answered with one OKAY beat");
    else if (first !== expected) begin
      $display("[%0d] read of %h returned %h, memory holds %h", cycle, addr, first, expected);
      tb_error("a normal read returned data other than the memory's");
    end
  end
endtask

// Clear a fault and require split mode within the phase timeouts
task automatic mends_clear(input integer pair, input integer limit);
  reg [31:0] count;
  begin
    reg_write(pair_reg(pair, `CPO_REG_FAULT_CLEAR), 32'd1);
    wait_mode(pair, `CPO_MODE_SPLIT, limit);
    in_lock[pair] = 1'b0;
    reg_read(pair_reg(pair, `CPO_REG_FAULT_COUNT), count);
    if (count != 32'd0) tb_error("a new fault was raised during the fault clear");
  end
endtask

// Hold the fabric's write responses until it has taken some drained lines
task automatic mends_hold_b(input integer pair, input integer lines);
  integer base;
  reg [63:0] limit;
  begin
    if (pair == 0) begin
      pair_slot[0].mem.b_hold = 1'b1;
      base = pair_slot[0].mem.writes_accepted;
    end else begin
      pair_slot[1].mem.b_hold = 1'b1;
      base = pair_slot[1].mem.writes_accepted;
    end
    limit = cycle + 40000;
    while (((pair == 0) ? pair_slot[0].mem.writes_accepted : pair_slot[1].mem.writes_accepted) <
           base + lines) begin
      @(posedge clk);
      if (cycle > limit) fail("no drained line reached the fabric");
    end
  end
endtask

// Release the held responses, the first one with SLVERR, in the cycle after this call
task automatic mends_error_b(input integer pair);
  if (pair == 0) begin
    pair_slot[0].mem.b_error_next = 1'b1;
    pair_slot[0].mem.b_hold = 1'b0;
  end else begin
    pair_slot[1].mem.b_error_next = 1'b1;
    pair_slot[1].mem.b_hold = 1'b0;
  end
endtask

// A line-crossing or exclusive read near a write-error fault on pair 1
task automatic test_refused_read_fault;
  integer kind;
  integer offset;
  integer skew;
  integer hangs;
  integer refused;
  reg [63:0] at;
  reg [63:0] taken;
  reg [63:0] done_at;
  reg [63:0] clear_release;
  integer beats;
  integer slverr;
  integer other;
  integer last_bad;
  reg [127:0] first;
  reg [127:0] any_bits;
  reg [31:0] count_before;
  reg [31:0] count_after;
  reg done;
  reg [8*160-1:0] text;
  begin
    setup_boot(1);
    pair_slot[1].ref_model.unchecked_ids = (64'd1 << `MENDS_ODD_ID) | (64'd1 << `MENDS_NORMAL_ID);
    reg_write(pair_reg(1, `CPO_REG_WATERMARK), 32'd25);
    reg_write(pair_reg(1, `CPO_REG_RETRY_LIMIT), 32'd7);
    reg_write(pair_reg(1, `CPO_REG_TIMEOUT), 32'h100C_0C0C);
    for (kind = 0; kind < 2; kind = kind + 1)
      for (offset = -16; offset <= 13; offset = offset + 1) begin
        skew = 1 + (offset + 16 + kind * 5) % 16;
        enter_lock(1, skew, 64, 256);
        run_cycles(200 + 7 * (offset + 16));
        mends_hold_b(1, 3);
        reg_read(pair_reg(1, `CPO_REG_CNT_PROTERR), count_before);

        // Arm the reads on both cores, skew apart, then time the SLVERR
        @(negedge clk);
        at = cycle + 24;
        if (kind == 0) begin
          mends_probe(2, 0, at, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h230, 8'd2, 3'd4, 1'b0);
          mends_probe(3, 0, at + skew, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h230, 8'd2, 3'd4, 1'b0);
        end else begin
          mends_probe(2, 0, at, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h300, 8'd0, 3'd4, 1'b1);
          mends_probe(3, 0, at + skew, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h300, 8'd0, 3'd4, 1'b1);
        end
        mends_probe(2, 1, at + 2, `MENDS_NORMAL_ID, `MENDS_QUIET_BASE + 40'h410, 8'd0, 3'd4, 1'b0);
        mends_probe(3, 1, at + 2 + skew, `MENDS_NORMAL_ID, `MENDS_QUIET_BASE + 40'h410, 8'd0, 3'd4,
                    1'b0);
        while (cycle + 3 + offset < at) @(negedge clk);
        mends_error_b(1);
        wait_fault(2000);
        reg_expect(pair_reg(1, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_WRITE_ERROR},
                   32'hFFFF_FFFF);
        run_cycles(30 + (offset + 16) * 3 % 100);

        // Clear, then check both reads
        $sformat(text, "%0s read, skew %0d, offset %0d: clearing the fault raised near cycle %0d",
                 kind == 0 ? "line-crossing" : "exclusive", skew, offset, fault_cycle - 2);
        note(text);
        mends_clear(1, 3 * 4096 + 2000);
        clear_release = release_cycle[1];
        mends_probe_wait(2, 0, 4000, done);
        mends_probe_wait(2, 1, 4000, done);
        mends_probe_result(2, 0, taken, done_at, beats, slverr, other, last_bad, first, any_bits);
        $sformat(text, "read taken in cycle %0d, %0d cycles from the fault, clear released in %0d",
                 taken, $signed(taken - (fault_cycle - 2)), clear_release);
        note(text);
        refused = 0;
        if (taken == 64'hFFFF_FFFF_FFFF_FFFF) note("the read was never issued, because a flush dropped it first");
        else if (taken < clear_release) begin
          refused = 1;
          mends_expect_refused(2, 0, kind == 0 ? 8'd2 : 8'd0, "refused read");
        end else if (done_at == 64'hFFFF_FFFF_FFFF_FFFF || beats != (kind == 0 ? 3 : 1) ||
                     slverr != 0 || other != 0 || last_bad != 0)
          tb_error("a read taken in split mode was not passed through");
        mends_expect_served(2, 1, `MENDS_QUIET_BASE + 40'h410, "normal read");
        reg_read(pair_reg(1, `CPO_REG_CNT_PROTERR), count_after);
        if (count_after - count_before != refused) begin
          $display("[%0d] CNT_PROTERR %0d before, %0d after, %0d refused", cycle, count_before, count_after,
                   refused);
          tb_error("CNT_PROTERR did not count each refused read once");
        end
        if (tb_errors != 0) fail(tb_error_text);
        run_cycles(200);
      end
  end
endtask

// Refused reads during a rollback and after a fault in split mode
task automatic test_refused_read_discard;
  integer offset;
  integer skew;
  integer in_discard;
  reg [63:0] at;
  reg [63:0] taken;
  reg [63:0] done_at;
  reg [63:0] rise;
  integer beats;
  integer slverr;
  integer other;
  integer last_bad;
  reg [127:0] first;
  reg [127:0] any_bits;
  reg [31:0] count_before;
  reg [31:0] count_after;
  reg [31:0] rollbacks;
  reg [63:0] limit;
  reg done;
  reg [8*160-1:0] text;
  begin
    setup_boot(1);
    pair_slot[1].ref_model.unchecked_ids = (64'd1 << `MENDS_ODD_ID) | (64'd1 << `MENDS_NORMAL_ID);
    reg_write(pair_reg(1, `CPO_REG_RETRY_LIMIT), 32'd7);
    reg_write(pair_reg(1, `CPO_REG_TIMEOUT), 32'h100C_0C0C);
    in_discard = 0;

    // Sweep the read across the start of a rollback
    skew = 3;
    enter_lock(1, skew, 64, 256);
    for (offset = -6; offset <= 10; offset = offset + 1) begin
      run_cycles(900);
      reg_read(pair_reg(1, `CPO_REG_CNT_PROTERR), count_before);
      reg_read(pair_reg(1, `CPO_REG_CNT_ROLLBACK), rollbacks);
      @(negedge clk);
      at = cycle + 20;
      core_inject(3, `TB_INJ_RETIRE, at + skew, 10'd0, 6'd3, 1'b0);
      mends_probe(2, 0, at + offset, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h1F0, 8'd1, 3'd4, 1'b0);
      mends_probe(3, 0, at + offset + skew, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h1F0, 8'd1, 3'd4,
                  1'b0);

      // Wait for the injection, which waits for the checker's next retire beat
      limit = cycle + 64'd4000;
      while (core_slot[3].core.inj_armed && cycle < limit) @(posedge clk);
      if (core_slot[3].core.inj_armed) tb_error("the checker retired nothing after the injection was armed");
      run_cycles(200);
      wait_mode(1, `CPO_MODE_LOCK, 20000);
      core_disarm(3);
      mends_probe_wait(2, 0, 4000, done);
      rise = drain_rise_cycle[1];
      mends_probe_result(2, 0, taken, done_at, beats, slverr, other, last_bad, first, any_bits);
      if (taken >= rise && taken != 64'hFFFF_FFFF_FFFF_FFFF) in_discard = in_discard + 1;
      $sformat(text, "offset %0d: read taken in %0d, primary drain rose in %0d", offset, taken, rise);
      note(text);
      reg_read(pair_reg(1, `CPO_REG_CNT_PROTERR), count_after);
      if (taken == 64'hFFFF_FFFF_FFFF_FFFF) begin
        note("the read was never issued, because the rollback flush dropped it first");
        if (count_after != count_before) tb_error("CNT_PROTERR counted a read that was never issued");
      end else begin
        mends_expect_refused(2, 0, 8'd1, "read around a rollback");
        if (count_after - count_before != 1) tb_error("CNT_PROTERR did not count the refused read once");
      end
      reg_read(pair_reg(1, `CPO_REG_CNT_ROLLBACK), count_after);
      if (count_after == rollbacks) tb_error("the injected difference started no rollback");
      if (tb_errors != 0) fail(tb_error_text);
    end
    $sformat(text, "%0d refused reads were taken in discard state", in_discard);
    note(text);
    if (in_discard == 0) tb_error("no read was taken in discard state");
    exit_lock(1);

    // Fault the post-exit drain in split mode with reads waiting on it
    for (offset = -8; offset <= 8; offset = offset + 2) begin
      enter_lock(1, 2, 64, 256);
      run_cycles(500);
      mends_hold_b(1, 3);
      exit_lock(1);
      reg_read(pair_reg(1, `CPO_REG_CNT_PROTERR), count_before);
      @(negedge clk);
      at = cycle + 20;
      mends_probe(2, 0, at + offset, `MENDS_ODD_ID, `MENDS_QUIET_BASE + 40'h1F0, 8'd1, 3'd4, 1'b0);
      mends_probe(2, 1, at + offset + 1, `MENDS_NORMAL_ID, `MENDS_QUIET_BASE + 40'h410, 8'd0, 3'd4,
                  1'b0);
      while (cycle < at) @(negedge clk);
      mends_error_b(1);
      wait_fault(2000);
      run_cycles(60);
      mends_clear(1, 3 * 4096 + 2000);
      mends_probe_wait(2, 0, 4000, done);
      mends_probe_wait(2, 1, 4000, done);
      mends_probe_result(2, 0, taken, done_at, beats, slverr, other, last_bad, first, any_bits);
      reg_read(pair_reg(1, `CPO_REG_CNT_PROTERR), count_after);
      $sformat(text, "split fault, offset %0d: read taken %0d, %0d beats, %0d SLVERR, CNT_PROTERR +%0d",
               offset, taken, beats, slverr, count_after - count_before);
      note(text);
      if (taken == 64'hFFFF_FFFF_FFFF_FFFF) note("the read was never issued, because the clear's flush dropped it first");
      else if (done_at == 64'hFFFF_FFFF_FFFF_FFFF || beats != 2 || last_bad != 0 || other != 0)
        tb_error("a line-crossing read near a split-mode fault was not answered with its two beats");
      else if (slverr != 0 && (slverr != 2 || any_bits != 128'd0 || count_after - count_before != 1))
        tb_error("a line-crossing read was refused only in part, or uncounted");
      else if (slverr == 0 && count_after != count_before)
        tb_error("CNT_PROTERR counted a read that was passed through");
      mends_expect_served(2, 1, `MENDS_QUIET_BASE + 40'h410, "normal read near a split fault");
      if (tb_errors != 0) fail(tb_error_text);
      run_cycles(300);
    end
  end
endtask

// BREADY pulled low on the drained checker of pair 0, one cycle after the primary's release
reg [1:0] drop_stage;
integer drop_offset;
reg [63:0] drop_release;
reg [63:0] drop_cycle;
reg drop_last_drain;

initial drop_stage = 2'd0;

always @(negedge clk) begin : drop_monitor
  case (drop_stage)
    2'd1:
    if (core_flush_req[0] && core_flush_req[1]) drop_stage = 2'd2;
    2'd2:
    if (!core_drain_req[0] && drop_last_drain) begin
      drop_release = cycle;
      drop_stage = 2'd3;
    end
    default: ;
  endcase
  if (drop_stage == 2'd3 && core_slot[1].core.bready_drop) begin
    core_slot[1].core.bready_drop = 1'b0;
    drop_stage = 2'd0;
  end else if (drop_stage == 2'd3 && cycle == drop_release + drop_offset) begin
    core_slot[1].core.bready_drop = 1'b1;
    drop_cycle = cycle;
  end
  drop_last_drain = core_drain_req[0];
end

// Check the comparator's answer to a checker BREADY difference at release + offset
task automatic drop_check(input integer skew, input integer offset, input integer rollbacks_before,
                          input integer injected, input [8*20-1:0] label);
  reg [31:0] rollbacks;
  reg [31:0] time_value;
  reg [31:0] lanes;
  reg [63:0] limit;
  reg [8*160-1:0] text;
  begin
    limit = cycle + 40000;
    while (drop_stage != 2'd0) begin
      @(posedge clk);
      if (cycle > limit) fail("the checker release for the BREADY drop never came");
    end
    repeat (skew + 12) @(posedge clk);
    reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);
    reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), time_value);
    reg_read(pair_reg(0, `CPO_REG_MISMATCH_LANE), lanes);
    $sformat(text, "%0s, skew %0d: BREADY low in checker cycle T + %0d (T = %0d), MISMATCH_TIME %0d, lanes %03h, rollbacks %0d",
             label, skew, offset, drop_release, time_value, lanes, rollbacks);
    note(text);
    if (drop_cycle != drop_release + offset) tb_error("the BREADY drop missed its cycle");
    if (offset < skew) begin
      if (rollbacks != rollbacks_before + injected || time_value >= drop_release)
        tb_error("the comparator flagged a difference on the checker before its release");
    end else begin
      if (rollbacks != rollbacks_before + injected + 1 || !lanes[`CPO_LANE_BREADY] ||
          time_value < drop_release + skew || time_value > drop_release + skew + 3)
        tb_error("a BREADY difference in the first compared cycle was not flagged within skew + 3");
    end
  end
endtask

task automatic test_cmp_drained_checker;
  integer round;
  integer skew;
  integer offset;
  reg [31:0] rollbacks;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    for (round = 0; round < 3; round = round + 1) begin
      skew = (round == 0) ? 1 : (round == 1) ? 8 : 16;
      for (offset = 0; offset <= skew; offset = offset + 1) begin
        // After an entry
        reg_write(pair_reg(0, `CPO_REG_SKEW), skew);
        reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 64);
        reg_write(pair_reg(0, `CPO_REG_INTERVAL), 1024);
        ref_image_words(0, 64);
        reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);
        drop_offset = offset;
        drop_stage = 2'd1;
        request_mode(0, `CPO_MODE_LOCK);
        drop_check(skew, offset, rollbacks, 0, "entry");
        wait_mode(0, `CPO_MODE_LOCK, 40000);
        in_lock[0] = 1'b1;
        run_cycles(400);

        // After a rollback
        reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);
        drop_offset = offset;
        drop_stage = 2'd1;
        core_inject(1, `TB_INJ_RETIRE, cycle + 64'd10, 10'd0, 6'd3, 1'b0);
        drop_check(skew, offset, rollbacks, 1, "rollback");
        core_disarm(1);
        wait_mode(0, `CPO_MODE_LOCK, 40000);
        run_cycles(400);
        exit_lock(0);
        if (tb_errors != 0) fail(tb_error_text);
        run_cycles(200);
      end
    end
  end
endtask

// Device load of the checker after an exit, with the fabric's ARREADY low around the last B
reg dev_watch;
integer dev_r_beats;
reg [1:0] dev_r_resp;
reg [127:0] dev_r_data;
reg [63:0] dev_ar_cycle;
integer dev_b_left;

initial dev_watch = 1'b0;

always @(negedge clk) begin : dev_monitor
  if (dev_watch && rst_n) begin
    if (s_axi_arvalid[1] && s_axi_arready[1] && !s_axi_arcache[4+`CPO_CACHE_MODIFIABLE] &&
        dev_ar_cycle == 64'hFFFF_FFFF_FFFF_FFFF)
      dev_ar_cycle = cycle;
    if (s_axi_rvalid[1] && s_axi_rready[1] && s_axi_rid[6+:6] == `TB_DEV_RID) begin
      dev_r_beats = dev_r_beats + 1;
      dev_r_resp = s_axi_rresp[2+:2];
      dev_r_data = s_axi_rdata[128+:128];
    end
  end
end

task automatic test_device_read_exit_stall;
  integer round;
  integer window;
  integer lead;
  reg [63:0] count;
  reg [63:0] limit;
  reg [63:0] last_b;
  integer reads_before;
  reg [8*160-1:0] text;
  begin
    setup_boot(0);
    for (round = 0; round < 24; round = round + 1) begin
      window = 1 + round % 8;
      lead = 8 * (round / 8);
      enter_lock(0, 2, 64, 1024);
      run_cycles(600 + 37 * round);
      mends_hold_b(0, 4);
      request_mode(0, `CPO_MODE_SPLIT);

      // Make the checker's first instruction after the exit a device load
      limit = cycle + 40000;
      while (core_flush_req[1] !== 1'b1) begin
        @(posedge clk);
        if (cycle > limit) fail("the exit never flushed the checker");
      end
      count = core_slot[1].core.image[`TB_W_INSTRET];
      core_script_entry(1, 0, `TB_K_DLD, `TB_DEV_BASE + 40'h110, 7'd0);
      core_script_start(1, count, 1, 1'b0);
      dev_r_beats = 0;
      dev_ar_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
      dev_watch = 1'b1;
      reads_before = pair_slot[0].mem.device_reads;

      // Let the held write responses go, and hold ARREADY low from two responses before the last
      repeat (lead) @(negedge clk);
      pair_slot[0].mem.b_hold = 1'b0;
      limit = cycle + 40000;
      while (!(m_axi_bvalid[0] && m_axi_bready[0] && pair_slot[0].mem.b_count == 1)) begin
        @(negedge clk);
        if (pair_slot[0].mem.b_count <= 2) pair_slot[0].mem.read_stall = 1'b1;
        if (cycle > limit) fail("the held write responses never drained");
      end
      last_b = cycle;
      repeat (window) @(negedge clk);
      pair_slot[0].mem.read_stall = 1'b0;
      limit = cycle + 40000;
      while (dev_ar_cycle == 64'hFFFF_FFFF_FFFF_FFFF) begin
        @(negedge clk);
        if (cycle > limit) fail("the checker's device load never reached the gate");
      end
      $sformat(text, "exit released in %0d, device AR taken in %0d, last B in %0d, ARREADY back in %0d",
               release_cycle[0], dev_ar_cycle, last_b, cycle + 1);
      note(text);
      wait_mode(0, `CPO_MODE_SPLIT, 40000);
      in_lock[0] = 1'b0;

      // One device read, answered to the checker
      limit = cycle + 4000;
      while (dev_r_beats == 0 && cycle < limit) @(posedge clk);
      run_cycles(200);
      dev_watch = 1'b0;
      $sformat(text, "ARREADY low to last B + %0d: %0d device reads at the fabric, %0d R beats to the checker, data %h",
               window, pair_slot[0].mem.device_reads - reads_before, dev_r_beats, dev_r_data[63:0]);
      note(text);
      if (pair_slot[0].mem.device_reads - reads_before != 1)
        tb_error("the device did not see exactly one read");
      if (dev_r_beats != 1 || dev_r_resp != `CPO_RESP_OKAY || dev_r_data[63:60] != 4'hD)
        tb_error("the checker did not get its device data");
      if (tb_errors != 0) fail(tb_error_text);
    end
  end
endtask

// Reset in mid-traffic and check the block as it comes out
task automatic reset_and_check(input integer cycles, input [8*40-1:0] label);
  reg [31:0] data;
  reg [8*160-1:0] text;
  begin
    $sformat(text, "reset of %0d cycles %0s", cycles, label);
    note(text);
    pair_slot[0].mem.b_hold = 1'b0;
    pair_slot[0].mem.read_stall = 1'b0;
    core_disarm(1);
    apply_reset(cycles, 1'b1);
    in_lock = 2'b00;
    wait (!apb_cmd_valid);
    if (apb_cycle != 64'd1 || apb_rsp_err !== 1'b0 || apb_rsp_rdata !== `CPO_ID_VALUE)
      tb_error("an APB read started in the first cycle after reset failed");
    repeat (4) @(posedge clk);
    check_early_offers(4'b0101);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ENTRY), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_CKPT), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_MISMATCH_TIME), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_MISMATCH_LANE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_SKEW), 32'd2, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd512, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_1010, 32'hFFFF_FFFF);
    if (fault_o !== `CPO_FAULT_OK) tb_error("fault_o reports a fault after reset");
    reg_read(`CPO_REG_CYCLE, data);
    if (data != apb_cycle[31:0]) tb_error("CYCLE does not read the number of its access cycle");
    check_reset_rules();
    if (tb_errors != 0) fail(tb_error_text);

    // Traffic and a lock round trip after the reset
    setup_boot(0);
    run_cycles(1000);
    enter_lock(0, 2, 64, 1024);
    run_cycles(800);
    exit_lock(0);
    run_cycles(500);
  end
endtask

task automatic test_reset_lock_gate;
  integer length;
  reg [63:0] limit;
  begin
    setup_boot(0);
    for (length = 1; length <= 3; length = length + 2) begin
      // Lock with four or more lines in the gate
      enter_lock(0, 4, 64, 1024);
      run_cycles(500);
      mends_hold_b(0, 4);
      reset_and_check(length, "in lock with lines in the gate");

      // Entry
      reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd512);
      ref_image_words(0, 512);
      request_mode(0, `CPO_MODE_LOCK);
      while (core_flush_req[0] !== 1'b1) @(posedge clk);
      repeat (40) @(posedge clk);
      reset_and_check(length, "during an entry");

      // Rollback, with lines held
      enter_lock(0, 3, 64, 1024);
      run_cycles(500);
      mends_hold_b(0, 4);
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd10, 10'd0, 6'd3, 1'b0);
      limit = cycle + 4000;
      while (!(core_flush_req[0] && core_flush_req[1])) begin
        @(posedge clk);
        if (cycle > limit) fail("the injected difference started no rollback");
      end
      repeat (30) @(posedge clk);
      reset_and_check(length, "during a rollback");

      // Fault mode, with lines held
      enter_lock(0, 2, 64, 1024);
      run_cycles(500);
      mends_hold_b(0, 5);
      @(negedge clk);
      mends_error_b(0);
      wait_fault(4000);
      pair_slot[0].mem.b_hold = 1'b1;
      run_cycles(40);
      reset_and_check(length, "in fault mode");

      // Post-exit drain
      enter_lock(0, 2, 64, 1024);
      run_cycles(500);
      mends_hold_b(0, 4);
      exit_lock(0);
      run_cycles(20);
      reset_and_check(length, "while the gate drains after an exit");
    end
    check_device_pops = 1'b0;
  end
endtask

`undef MENDS_ODD_ID
`undef MENDS_NORMAL_ID
`undef MENDS_QUIET_BASE

// Run the test named by test_name if it belongs here
task automatic run_mends_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "refused_read_fault": test_refused_read_fault();
      "refused_read_discard": test_refused_read_discard();
      "cmp_drained_checker": test_cmp_drained_checker();
      "device_read_exit_stall": test_device_read_exit_stall();
      "reset_lock_gate": test_reset_lock_gate();
      default: found = 1'b0;
    endcase
  end
endtask
