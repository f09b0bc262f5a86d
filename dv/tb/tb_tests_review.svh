// Tests of the second design review's cases, included in tb_tests.svh

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Observations at the ports of pair 0 and of the reference models
reg [63:0] review_dev_r_cycle;
reg [63:0] review_dev_r_value;
reg review_dev_r_drain;
integer review_dev_r_count;
reg [63:0] review_dld_cycle;
integer review_dld_count;
reg [63:0] review_retire_cycle;
reg [39:0] review_aw_addr[0:63];
reg [7:0] review_aw_len[0:63];
reg [2:0] review_aw_size[0:63];
reg [5:0] review_aw_id[0:63];
reg review_aw_dev[0:63];
integer review_aw_count;
integer review_w_count;
integer review_w_beat;
reg [39:0] review_w_addr;
reg [127:0] review_w_data;
reg [15:0] review_w_strb;
reg [1:0] review_drain_last;
reg [1:0] review_pc_armed;
reg [63:0] review_first_pc[0:1];
reg [63:0] review_pc_written[0:1];
reg [1:0] review_primary_drain_last;
integer review_open_max[0:1];
integer review_open_at_ckpt[0:1];
integer review_wmark_hits[0:1];
integer review_ckpts[0:1];
integer review_held_max[0:1];
integer review_wmark_lines;
reg review_watch_open;
integer review_dev_held_max;
integer review_dev_ar_held;
reg [63:0] review_dev_ar_cycle;
integer review_dev_wait_max;
integer review_full_reads;
reg review_x_capture;
reg review_x_armed;
reg review_x_leaked;
reg [39:0] review_x_addr;
reg [127:0] review_x_data;
reg [15:0] review_x_strb;
reg [5:0] review_x_id;
reg [63:0] review_x_cycle;
reg [63:0] review_x_acked;
reg [63:0] review_x_leak_cycle;
integer review_x_commits;
integer review_fabric_dev_ar;
integer review_dev_ar_at_release;

initial begin : review_init
  review_dev_r_count = 0;
  review_dev_r_cycle = 64'd0;
  review_dev_r_value = 64'd0;
  review_dev_ar_cycle = 64'd0;
  review_dld_cycle = 64'd0;
  review_retire_cycle = 64'd0;
  review_first_pc[0] = 64'd0;
  review_first_pc[1] = 64'd0;
  review_pc_written[0] = 64'd0;
  review_pc_written[1] = 64'd0;
  review_dld_count = 0;
  review_aw_count = 0;
  review_w_count = 0;
  review_w_beat = 0;
  review_drain_last = 2'b00;
  review_primary_drain_last = 2'b00;
  review_pc_armed = 2'b00;
  review_watch_open = 1'b0;
  review_dev_held_max = 0;
  review_dev_wait_max = 0;
  review_full_reads = 0;
  review_dev_ar_held = 0;
  review_x_capture = 1'b0;
  review_x_armed = 1'b0;
  review_x_leaked = 1'b0;
  review_x_acked = 64'd0;
  review_x_commits = 0;
  review_fabric_dev_ar = 0;
  review_dev_ar_at_release = 0;
  review_open_max[0] = 0;
  review_open_max[1] = 0;
  review_open_at_ckpt[0] = 0;
  review_open_at_ckpt[1] = 0;
  review_wmark_hits[0] = 0;
  review_wmark_hits[1] = 0;
  review_ckpts[0] = 0;
  review_ckpts[1] = 0;
  review_held_max[0] = 0;
  review_held_max[1] = 0;
  review_wmark_lines = 1;
end

// Lines of a pair's reference gate: open epoch and all held
function automatic integer review_open_lines(input integer pair);
  if (pair == 0)
    review_open_lines = pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_commit;
  else review_open_lines = pair_slot[1].ref_model.ln_tail - pair_slot[1].ref_model.ln_commit;
endfunction

function automatic integer review_held_lines(input integer pair);
  if (pair == 0)
    review_held_lines = pair_slot[0].ref_model.ln_tail - pair_slot[0].ref_model.ln_head;
  else review_held_lines = pair_slot[1].ref_model.ln_tail - pair_slot[1].ref_model.ln_head;
endfunction

// Print the handshakes of pair 0 when +REVIEW_TRACE is given
reg review_trace;
reg [7:0] review_trace_last;
initial begin
  review_trace = $test$plusargs("REVIEW_TRACE");
  review_trace_last = 8'd0;
end

always @(posedge clk) begin : review_tracer
  reg [7:0] now;
  integer core;
  if (rst_n && review_trace) begin
    now = {core_flush_ack[1:0], core_flush_req[1:0], core_drain_ack[1:0], core_drain_req[1:0]};
    if (now != review_trace_last)
      $display("[%0d] trace: drain req %b ack %b, flush req %b ack %b", cycle, core_drain_req[1:0],
               core_drain_ack[1:0], core_flush_req[1:0], core_flush_ack[1:0]);
    if (core_drain_req[0] && !review_trace_last[0])
      $display("[%0d] trace: primary drain rises with %0d open and %0d undrained lines", cycle,
               review_open_lines(0), review_held_lines(0));
    review_trace_last = now;
    for (core = 0; core < 2; core = core + 1) begin
      if (s_axi_arvalid[core] && s_axi_arready[core] && !s_axi_arcache[core*4+1])
        $display("[%0d] trace: core %0d device AR %h", cycle, core, s_axi_araddr[core*40+:40]);
      if (s_axi_rvalid[core] && s_axi_rready[core] && s_axi_rid[core*6+:6] == `TB_DEV_RID)
        $display("[%0d] trace: core %0d device R %h", cycle, core, s_axi_rdata[core*128+:64]);
    end
    if (m_axi_arvalid[0] && m_axi_arready[0] && !m_axi_arcache[1])
      $display("[%0d] trace: fabric device AR %h id %h", cycle, m_axi_araddr[39:0], m_axi_arid[6:0]);
  end
end

always @(posedge clk) begin : review_monitor
  integer pair;
  integer core;
  integer slot;
  integer lines;
  reg [39:0] beat_address;
  reg [127:0] data;
  if (rst_n) begin
    // Record device responses and device loads retired at the primary of pair 0
    if (s_axi_rvalid[0] && s_axi_rready[0] && s_axi_rid[5:0] == `TB_DEV_RID) begin
      data = s_axi_rdata[127:0];
      review_dev_r_cycle = cycle;
      review_dev_r_value = data[63:0] | data[127:64];
      review_dev_r_drain = core_drain_req[0];
      review_dev_r_count = review_dev_r_count + 1;
      if (cycle - review_dev_ar_cycle > review_dev_wait_max && in_lock[0])
        review_dev_wait_max = cycle - review_dev_ar_cycle;
      if (review_dev_ar_held >= 240) review_full_reads = review_full_reads + 1;
      review_dev_ar_held = 0;
    end
    if (core_ret_valid[5:0] != 6'd0) review_retire_cycle = cycle;
    for (slot = 0; slot < `CPO_RET_SLOTS; slot = slot + 1)
      if (core_ret_valid[slot] && core_ret_insn[slot*32+4+:4] == `TB_K_DLD) begin
        review_dld_cycle = cycle;
        review_dld_count = review_dld_count + 1;
      end

    // Place each W beat of core 0 at its address
    if (s_axi_awvalid[0] && s_axi_awready[0]) begin
      review_aw_addr[review_aw_count%64] = s_axi_awaddr[39:0];
      review_aw_len[review_aw_count%64] = s_axi_awlen[7:0];
      review_aw_size[review_aw_count%64] = s_axi_awsize[2:0];
      review_aw_id[review_aw_count%64] = s_axi_awid[5:0];
      review_aw_dev[review_aw_count%64] = !s_axi_awcache[`CPO_CACHE_MODIFIABLE];
      review_aw_count = review_aw_count + 1;
    end
    if (s_axi_wvalid[0] && s_axi_wready[0] && review_w_count < review_aw_count) begin
      slot = review_w_count % 64;
      beat_address = (review_w_beat == 0) ? review_aw_addr[slot] :
          {review_aw_addr[slot][39:4], 4'd0} + review_w_beat * 16;
      if (!review_aw_dev[slot]) begin
        review_w_addr = beat_address;
        review_w_data = s_axi_wdata[127:0];
        review_w_strb = s_axi_wstrb[15:0];
      end
      if (review_x_capture && !review_aw_dev[slot] && review_aw_len[slot] == 8'd0) begin
        review_x_capture = 1'b0;
        review_x_armed = 1'b1;
        review_x_addr = beat_address;
        review_x_data = s_axi_wdata[127:0];
        review_x_strb = s_axi_wstrb[15:0];
        review_x_id = review_aw_id[slot];
        review_x_cycle = cycle;
        review_x_acked = 64'd0;
        review_x_commits = pair_slot[0].ref_model.commits;
      end
      if (review_w_beat == review_aw_len[slot]) begin
        review_w_beat = 0;
        review_w_count = review_w_count + 1;
      end else review_w_beat = review_w_beat + 1;
    end
    if (review_x_armed && review_x_acked == 64'd0 && s_axi_bvalid[0] && s_axi_bready[0] &&
        s_axi_bid[5:0] == review_x_id && cycle > review_x_cycle)
      review_x_acked = cycle;

    // Watch the bytes of store X in the fabric memory of pair 0
    if (review_x_armed && !review_x_leaked) begin
      data = pair_slot[0].mem.mem[review_x_addr[15:4]];
      if (((data ^ review_x_data) & strb_bits(review_x_strb)) == 128'd0 &&
          review_x_acked != 64'd0) begin
        review_x_leaked = 1'b1;
        review_x_leak_cycle = cycle;
      end
    end

    // First PC each core of pair 0 retires after a release, and PCs written to it
    for (core = 0; core < 2; core = core + 1) begin
      if (!core_drain_req[core] && review_drain_last[core]) review_pc_armed[core] = 1'b1;
      if (review_pc_armed[core] && core_ret_valid[core*6]) begin
        if (review_trace)
          $display("[%0d] trace: core %0d first retires PC %h kind %0d after a release", cycle, core,
                   core_ret_pc[core*6*64+:64], core_ret_insn[core*6*32+4+:4]);
        review_first_pc[core] = core_ret_pc[core*6*64+:64];
        review_pc_armed[core] = 1'b0;
      end
      if (core_st_valid[core] && core_st_ready[core] && core_st_write[core] &&
          core_st_addr[core*10+:10] == 10'd0)
        review_pc_written[core] = core_st_wdata[core*64+:64];
    end
    if (!core_drain_req[0] && review_drain_last[0]) review_dev_ar_at_release = review_fabric_dev_ar;
    review_drain_last = core_drain_req[1:0];
    if (m_axi_arvalid[0] && m_axi_arready[0] && !m_axi_arcache[`CPO_CACHE_MODIFIABLE])
      review_fabric_dev_ar = review_fabric_dev_ar + 1;

    // Open lines when a checkpoint drain starts, and lines held at any time
    if (review_watch_open)
      for (pair = 0; pair < 2; pair = pair + 1) begin
        lines = review_held_lines(pair);
        if (lines > review_held_max[pair]) review_held_max[pair] = lines;
        if (core_drain_req[pair*2] && !review_primary_drain_last[pair] && in_lock[pair] &&
            !core_flush_req[pair*2]) begin
          lines = review_open_lines(pair);
          review_ckpts[pair] = review_ckpts[pair] + 1;
          if (lines > review_open_at_ckpt[pair]) review_open_at_ckpt[pair] = lines;
          if (lines >= review_wmark_lines) review_wmark_hits[pair] = review_wmark_hits[pair] + 1;
        end
        lines = review_open_lines(pair);
        if (lines > review_open_max[pair]) review_open_max[pair] = lines;
      end
    review_primary_drain_last = {core_drain_req[2], core_drain_req[0]};

    // Lines held when the primary's device read is taken in lock
    if (s_axi_arvalid[0] && s_axi_arready[0] && !s_axi_arcache[`CPO_CACHE_MODIFIABLE]) begin
      review_dev_ar_cycle = cycle;
      review_dev_ar_held = in_lock[0] ? review_held_lines(0) : 0;
      if (review_dev_ar_held > review_dev_held_max) review_dev_held_max = review_dev_ar_held;
    end
  end
end

task automatic review_wait_until(input [63:0] limit_cycle, input [8*128-1:0] what);
  if (cycle > limit_cycle) begin
    core_report(0);
    core_report(1);
    fail(what);
  end
endtask

// Device pops of pair 0 at the FIFO of one address offset
function automatic integer review_pops_at(input [11:0] offset);
  review_pops_at = pair_slot[0].mem.device_pops_at[offset[11:3]];
endfunction

// Stop pair 0, leave lock and let the fabric drain, before counting pops per FIFO
task automatic review_settle;
  begin
    halt_all();
    wait_quiet(60000);
    if (in_lock[0]) exit_lock(0);
    if (in_lock[1]) exit_lock(1);
    halt_all();
    wait_quiet(60000);
    wait_fabric_idle(200000);
  end
endtask

task automatic review_expect_cause(input integer pair, input [3:0] cause);
  reg_expect(pair_reg(pair, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, cause}, 32'hFFFF_FFFF);
endtask

// A transient turns the primary's device read toward another FIFO
task automatic test_review_device_addr_flip;
  reg [31:0] flag_time;
  reg [31:0] lanes;
  reg [31:0] count;
  reg [63:0] limit;
  integer skew;
  integer fifo_a;
  integer fifo_b;
  integer fifo_c;
  reg [8*128-1:0] text;
  begin
    skew = 16;
    setup_boot(0);
    core_slot[0].core.dev_slots = 4'h0;
    core_slot[1].core.dev_slots = 4'h0;
    core_program(0, 10'd0, 10'd0, 10'd0, 10'd0, 10'd12, 10'd0);
    core_program(1, 10'd0, 10'd0, 10'd0, 10'd0, 10'd12, 10'd0);
    run_cycles(1000);
    fifo_a = review_pops_at(12'h000);
    fifo_b = review_pops_at(12'h040);
    $sformat(text, "before lock: FIFO A (0x000) popped %0d times, FIFO B (0x040) %0d", fifo_a,
             fifo_b);
    note(text);
    reg_write(pair_reg(0, `CPO_REG_SKEW), skew);
    reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd64);
    reg_write(pair_reg(0, `CPO_REG_INTERVAL), 32'd65536);
    ref_image_words(0, 64);
    note("requesting lock at skew 16 with no stores, so the gate and the log stay empty");
    request_mode(0, `CPO_MODE_LOCK);
    limit = cycle + 20000;
    while (core_drain_ack[1:0] != 2'b11) begin
      @(posedge clk);
      review_wait_until(limit, "the cores did not drain for the entry");
    end
    core_inject(0, `TB_INJ_AR, cycle, 10'd0, 6'd0, 1'b0);
    note("armed: the primary's first device read in lock will name FIFO B");
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    in_lock[0] = 1'b1;
    wait_injection(0, 40000);
    $sformat(text, "primary's device read turned to FIFO B in cycle %0d", core_inj_cycle(0));
    note(text);
    wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd0, 20000, count);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), flag_time);
    reg_read(pair_reg(0, `CPO_REG_MISMATCH_LANE), lanes);
    $sformat(text, "mismatch flagged in cycle %0d (limit %0d), lanes 0x%03h, rollbacks %0d",
             flag_time, core_inj_cycle(0) + skew + 3, lanes, count);
    note(text);
    if (!lanes[`CPO_LANE_AR]) tb_error("MISMATCH_LANE does not name the AR lane");
    if (flag_time > core_inj_cycle(0) + skew + 3)
      tb_error("the AR mismatch was not flagged within skew + 3 cycles");
    run_cycles(6000);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd1, 32'hFFFF_FFFF);
    expect_no_fault(0);
    review_settle();
    fifo_a = review_pops_at(12'h000);
    fifo_b = review_pops_at(12'h040);
    fifo_c = review_pops_at(12'h100);
    $sformat(text, "FIFO A popped %0d times for %0d committed primary reads, FIFO B %0d times",
             fifo_a, pair_slot[0].ref_model.committed_dld_role[0], fifo_b);
    note(text);
    $sformat(text, "checker's FIFO (0x100) popped %0d times for %0d committed checker reads",
             fifo_c, pair_slot[0].ref_model.committed_dld_role[1]);
    note(text);
    if (fifo_b != 0) tb_error("FIFO B was popped by the faulty device read");
    if (fifo_a != pair_slot[0].ref_model.committed_dld_role[0])
      tb_error("FIFO A pops differ from the primary's committed device reads");
    if (fifo_c != pair_slot[0].ref_model.committed_dld_role[1])
      tb_error("the checker's FIFO pops differ from its committed device reads");
  end
endtask

// An entry's drain meets a device read the primary issued in split mode
task automatic test_review_entry_device_load;
  reg [63:0] ar_cycle;
  reg [63:0] limit;
  integer responses;
  integer pops_before;
  integer pops_after;
  integer loads_before;
  integer after_responses;
  integer after_loads;
  integer slot;
  reg [63:0] value;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    pair_slot[0].mem.configure(seed, 10'd750, 40, 80, 1'b1, 10'd100);
    core_program(0, 10'd110, 10'd40, 10'd110, 10'd30, 10'd40, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd110, 10'd30, 10'd40, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), 32'd64);
    reg_write(pair_reg(0, `CPO_REG_SKEW), 32'd4);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_100C);
    ref_image_words(0, 64);
    run_cycles(1500);
    note("waiting for the primary to issue a device read in split mode");
    limit = cycle + 20000;
    while (!(s_axi_arvalid[0] && s_axi_arready[0] && !s_axi_arcache[`CPO_CACHE_MODIFIABLE])) begin
      @(posedge clk);
      review_wait_until(limit, "the primary issued no device read");
    end
    ar_cycle = cycle;
    responses = review_dev_r_count;
    loads_before = review_dld_count;
    pops_before = 0;
    for (slot = 0; slot < 16; slot = slot + 1) pops_before = pops_before + review_pops_at(slot * 8);
    request_mode(0, `CPO_MODE_LOCK);
    limit = cycle + 100000;
    while (core_flush_req[0] !== 1'b1) begin
      @(posedge clk);
      review_wait_until(limit, "the entry did not reach its flush");
    end
    pops_after = 0;
    for (slot = 0; slot < 16; slot = slot + 1) pops_after = pops_after + review_pops_at(slot * 8);
    after_responses = review_dev_r_count;
    after_loads = review_dld_count;
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    in_lock[0] = 1'b1;
    $sformat(text, "device AR taken in cycle %0d, entry drain rose in cycle %0d, R in cycle %0d (value %h)",
             ar_cycle, drain_rise_cycle[0], review_dev_r_cycle, review_dev_r_value);
    note(text);
    $sformat(text, "device loads retired by the primary from the AR to the entry flush %0d, last in cycle %0d, pops %0d",
             after_loads - loads_before, review_dld_cycle, pops_after - pops_before);
    note(text);
    if (after_responses != responses + 1)
      tb_error("the primary did not get exactly one device response for its read");
    else if (review_dev_r_cycle <= drain_rise_cycle[0])
      tb_error("the device read was answered before drain_req rose, so the case was not reached");
    if (after_loads != loads_before + 1 || review_dld_cycle < review_dev_r_cycle)
      tb_error("the primary did not retire its device load once after the response");
    if (pops_after - pops_before != 1)
      tb_error("the primary's device FIFO was not popped exactly once");
    run_cycles(4000);
    expect_no_fault(0);
  end
endtask

// Wait for a device response at the primary of pair 0 in lock with drain_req low
task automatic review_open_device_read(output [63:0] value, output integer commits);
  integer responses;
  reg [63:0] limit;
  reg found;
  begin
    found = 1'b0;
    limit = cycle + 40000;
    while (!found) begin
      responses = review_dev_r_count;
      while (review_dev_r_count == responses) begin
        @(posedge clk);
        review_wait_until(limit, "no device read was answered in lock");
      end
      found = !review_dev_r_drain && review_dev_r_value != 64'd0;
    end
    value = review_dev_r_value;
    commits = pair_slot[0].ref_model.commits;
  end
endtask

// After a rollback the primary must see the logged value again before any newer one
task automatic review_expect_replay(input [63:0] value, input integer commits);
  reg [63:0] limit;
  reg [63:0] flush_cycle;
  integer responses;
  reg done;
  reg [8*128-1:0] text;
  begin
    limit = cycle + 40000;
    while (core_flush_req[0] !== 1'b1) begin
      @(posedge clk);
      review_wait_until(limit, "no rollback flush followed");
    end
    flush_cycle = cycle;
    if (pair_slot[0].ref_model.commits != commits)
      tb_error("a checkpoint committed the logged read before the rollback, so the case was not reached");
    done = 1'b0;
    while (!done) begin
      responses = review_dev_r_count;
      while (review_dev_r_count == responses) begin
        @(posedge clk);
        review_wait_until(limit, "the logged device read was never replayed");
      end
      if (review_dev_r_value == value) done = 1'b1;
      else if (review_dev_r_value > value) begin
        $sformat(text, "after the rollback the primary read %h before the replay of %h",
                 review_dev_r_value, value);
        note(text);
        tb_error("the re-executed device read popped the FIFO again instead of replaying");
        done = 1'b1;
      end
    end
    $sformat(text, "rollback flush in cycle %0d, logged value %h replayed in cycle %0d", flush_cycle,
             value, review_dev_r_cycle);
    note(text);
  end
endtask

// Exits and interrupts that meet a rollback with a logged device read in the open epoch
task automatic test_review_exit_after_rollback;
  integer step;
  integer commits;
  reg [63:0] value;
  reg [31:0] status;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd60, 10'd10, 10'd20, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd60, 10'd10, 10'd20, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    for (step = 0; step < 3; step = step + 1) begin
      enter_lock(0, 3, 64, 65536);
      run_cycles(1500);
      review_open_device_read(value, commits);
      $sformat(text, "device value %h logged in the open epoch in cycle %0d", value,
               review_dev_r_cycle);
      note(text);
      case (step)
        0: begin
          note("requesting an exit whose checkpoint will find the checker's word 5 flipped");
          core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd5, 6'd3, 1'b0);
          request_mode(0, `CPO_MODE_SPLIT);
          review_expect_replay(value, commits);
        end
        1: begin
          note("diverging the checker, then requesting an exit during the rollback");
          core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd7, 1'b0);
          review_expect_replay_request(value, commits);
        end
        default: begin
          note("diverging the checker, then raising an interrupt and requesting an exit during the rollback");
          core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd7, 1'b0);
          review_expect_replay_irq(value, commits);
        end
      endcase
      wait_mode(0, `CPO_MODE_SPLIT, 100000);
      irq_i[0] <= 1'b0;
      in_lock[0] = 1'b0;
      reg_read(pair_reg(0, `CPO_REG_FAULT_CAUSE), status);
      $sformat(text, "step %0d ended in split mode, FAULT_CAUSE 0x%08h", step, status);
      note(text);
      expect_no_fault(0);
      expect_counters(0, step + 1, step + 1, step + 1);
      run_cycles(1000);
    end
  end
endtask

// The exit request is written while the rollback runs
task automatic review_expect_replay_request(input [63:0] value, input integer commits);
  reg [63:0] limit;
  reg [31:0] status;
  begin
    limit = cycle + 40000;
    while (core_flush_req[0] !== 1'b1) begin
      @(posedge clk);
      review_wait_until(limit, "no rollback flush followed");
    end
    request_mode(0, `CPO_MODE_SPLIT);
    reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    if (status[8:4] >= `CPO_PH_RB_FLUSH && status[8:4] <= `CPO_PH_RB_RELEASE &&
        (!status[12] || status[17:16] != `CPO_MODE_SPLIT))
      tb_error("STATUS does not show the exit queued during the rollback");
    review_expect_replay(value, commits);
  end
endtask

// An interrupt level rises while the rollback runs
task automatic review_expect_replay_irq(input [63:0] value, input integer commits);
  reg [63:0] limit;
  begin
    limit = cycle + 40000;
    while (core_flush_req[0] !== 1'b1) begin
      @(posedge clk);
      review_wait_until(limit, "no rollback flush followed");
    end
    irq_i[0] <= 1'b1;
    request_mode(0, `CPO_MODE_SPLIT);
    review_expect_replay(value, commits);
  end
endtask

// An exit requested while the primary's device read waits in the gate
task automatic test_review_exit_device_hold;
  reg [63:0] limit;
  reg [63:0] ar_cycle;
  integer responses;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd60, 10'd10, 10'd20, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd60, 10'd10, 10'd20, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_0C10);
    enter_lock(0, 3, 64, 65536);
    run_cycles(1500);
    limit = cycle + 40000;
    while (!(s_axi_arvalid[0] && s_axi_arready[0] && !s_axi_arcache[`CPO_CACHE_MODIFIABLE] &&
             !core_drain_req[0] && review_open_lines(0) > 0)) begin
      @(posedge clk);
      review_wait_until(limit, "the primary issued no device read in lock");
    end
    ar_cycle = cycle;
    responses = review_dev_r_count;
    $sformat(text, "device read taken in cycle %0d with %0d open lines, requesting an exit", ar_cycle,
             review_open_lines(0));
    note(text);
    request_mode(0, `CPO_MODE_SPLIT);
    wait_mode(0, `CPO_MODE_SPLIT, 100000);
    in_lock[0] = 1'b0;
    $sformat(text, "split mode from cycle %0d, the read was answered in cycle %0d",
             both_release_cycle[0], review_dev_r_cycle);
    note(text);
    expect_no_fault(0);
    expect_counters(0, 1, 1, 0);
    run_cycles(2000);
    if (review_dev_r_count == responses) tb_error("the held device read was never answered");
  end
endtask

// Writes that keep coming while the gate drains after an exit
task automatic test_review_post_exit_writes;
  reg [63:0] exit_cycle;
  reg [63:0] limit;
  reg [63:0] through_cycle;
  integer responses;
  integer held;
  integer bound;
  reg [31:0] timeouts;
  reg [1:0] response;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    timeouts = 32'h0C10_1010;
    bound = 4096 + 400;
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), timeouts);
    core_program(0, 10'd110, 10'd40, 10'd200, 10'd100, 10'd0, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd200, 10'd100, 10'd0, 10'd0);
    enter_lock(0, 3, 64, 65536);
    pair_slot[0].mem.b_delay = 100;
    run_cycles(3000);
    note("leaving lock with the fabric answering every write after 100 cycles");
    request_mode(0, `CPO_MODE_SPLIT);
    limit = cycle + 100000;
    while (!(core_flush_req[1] && !core_flush_req[0])) begin
      @(posedge clk);
      review_wait_until(limit, "the exit did not reach its checker flush");
    end
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd30, 10'd0);
    core_program(1, 10'd0, 10'd0, 10'd0, 10'd5, 10'd0, 10'd0);
    wait_mode(0, `CPO_MODE_SPLIT, 100000);
    in_lock[0] = 1'b0;
    exit_cycle = both_release_cycle[0];
    held = review_held_lines(0);
    $sformat(text, "exit released in cycle %0d with %0d committed lines in the gate", exit_cycle,
             held);
    note(text);
    if (held == 0) tb_error("no committed line was left in the gate, so the case was not reached");

    // A device read of core 0 must complete while core 1 keeps writing
    responses = review_dev_r_count;
    limit = exit_cycle + bound;
    while (review_dev_r_count == responses) begin
      @(posedge clk);
      review_wait_until(limit, "the device read after the exit did not complete in time");
    end
    $sformat(text, "first device read after the exit answered in cycle %0d, %0d cycles after the release (bound %0d)",
             review_dev_r_cycle, review_dev_r_cycle - exit_cycle, bound);
    note(text);

    // Pass-through is reached once a checker write shows on the fabric with its own ID
    limit = exit_cycle + bound;
    while (!(m_axi_awvalid[0] && m_axi_awready[0] && m_axi_awid[6])) begin
      @(posedge clk);
      review_wait_until(limit, "the gate did not reach pass-through in time");
    end
    through_cycle = cycle;
    $sformat(text, "core 1 write passed through in cycle %0d, %0d cycles after the release",
             through_cycle, through_cycle - exit_cycle);
    note(text);
    expect_no_fault(0);

    // Exclusive writes get the fabric's own response
    note("core 1 issues an exclusive write without and then with a reservation");
    review_exclusive(1'b0, response);
    if (response != `CPO_RESP_OKAY)
      tb_error("an exclusive write the fabric did not reserve was not answered OKAY");
    review_exclusive(1'b1, response);
    if (response != `CPO_RESP_EXOKAY)
      tb_error("an exclusive write the fabric reserved was not answered EXOKAY");
    pair_slot[0].mem.b_delay = -1;
    run_cycles(2000);
    expect_no_fault(0);
  end
endtask

// One exclusive access of core 1, after it has gone quiet
task automatic review_exclusive(input reserve, output [1:0] response);
  reg [63:0] limit;
  reg [39:0] address;
  reg [8*128-1:0] text;
  begin
    core_halt_at(1, core_spec(1) + 64'd4);
    wait_quiet_core(1, 20000);
    address = `TB_MEM_BASE + 40'h4000 + (reserve ? 40'h1C0 : 40'h180);
    core_slot[1].core.start_exclusive(address, reserve);
    limit = cycle + 20000;
    while (!core_slot[1].core.excl_done) begin
      @(posedge clk);
      review_wait_until(limit, "the exclusive access did not complete");
    end
    response = core_slot[1].core.excl_bresp;
    if (!reserve) pair_slot[0].ref_model.loose[address[15:4]] = 16'hFFFF;
    $sformat(text, "exclusive write to %h %0s a reservation answered %0d, its read %0d", address,
             reserve ? "with" : "without", response, core_slot[1].core.excl_rresp);
    note(text);
    core_halt_at(1, 64'hFFFF_FFFF_FFFF_FFFF);
  end
endtask

task automatic wait_quiet_core(input integer core, input integer limit);
  reg [63:0] start;
  begin
    start = cycle;
    while (!core_quiet(core)) begin
      @(posedge clk);
      if (cycle - start > limit) fail("a core did not go quiet after halting");
    end
  end
endtask

// A fault with an acknowledged store in the open epoch, then a fault clear
task automatic test_review_fault_clear_contexts;
  reg [63:0] primary_boot;
  reg [63:0] checker_boot;
  reg [63:0] limit;
  integer commits;
  integer attempts;
  integer first;
  integer second;
  integer writes;
  integer repeats;
  integer reads_at_fault;
  reg caught;
  reg [8*128-1:0] text;
  begin
    primary_boot = `TB_CODE_BASE + 64'h340;
    checker_boot = `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h5C0;
    reg_write(pair_reg(0, `CPO_REG_BOOT_LO), checker_boot[31:0]);
    reg_write(pair_reg(0, `CPO_REG_BOOT_HI), checker_boot[63:32]);
    reg_write(pair_reg(0, `CPO_REG_PBOOT_LO), primary_boot[31:0]);
    reg_write(pair_reg(0, `CPO_REG_PBOOT_HI), primary_boot[63:32]);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd0);
    core_program(0, 10'd110, 10'd40, 10'd110, 10'd30, 10'd4, 10'd3);
    core_program(1, 10'd110, 10'd40, 10'd110, 10'd30, 10'd4, 10'd3);
    enter_lock(0, 3, 64, 65536);
    run_cycles(2000);

    // Catch a store acknowledged in the open epoch with no commit after it
    attempts = 0;
    caught = 1'b0;
    while (!caught) begin
      attempts = attempts + 1;
      if (attempts > 20) fail("no store stayed in the open epoch long enough");
      review_x_armed = 1'b0;
      review_x_capture = 1'b1;
      limit = cycle + 20000;
      while (!review_x_armed || review_x_acked == 64'd0) begin
        @(posedge clk);
        review_wait_until(limit, "the primary issued no acknowledged store");
      end
      commits = pair_slot[0].ref_model.commits;
      caught = commits == review_x_commits && !core_drain_req[0];
    end
    core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd5, 6'd11, 1'b0);
    $sformat(text, "store X to %h taken in cycle %0d, acknowledged in cycle %0d", review_x_addr,
             review_x_cycle, review_x_acked);
    note(text);
    note("the next checkpoint will read word 5 of the checker flipped");
    wait_fault(60000);
    in_lock[0] = 1'b0;
    reads_at_fault = review_fabric_dev_ar;
    if (pair_slot[0].ref_model.commits != commits)
      tb_error("a checkpoint committed store X before the fault, so the case was not reached");
    review_expect_cause(0, `CPO_CAUSE_RETRY_LIMIT);
    core_disarm(1);
    run_cycles(500);
    note("clearing the fault");
    clear_fault(0);
    limit = cycle + 2000;
    while (review_pc_armed != 2'b00) begin
      @(posedge clk);
      review_wait_until(limit, "a core retired nothing after the fault-clear release");
    end
    $sformat(text, "device reads sent to the fabric: %0d at the fault, %0d at the fault-clear release",
             reads_at_fault, review_dev_ar_at_release);
    note(text);
    if (review_dev_ar_at_release != reads_at_fault)
      tb_error("a device read was sent to the fabric in fault mode or during the fault clear");
    $sformat(text, "primary: PC written %h, first retired PC %h, PBOOT %h", review_pc_written[0],
             review_first_pc[0], primary_boot);
    note(text);
    $sformat(text, "checker: PC written %h, first retired PC %h, BOOT %h", review_pc_written[1],
             review_first_pc[1], checker_boot);
    note(text);
    if (review_pc_written[0] != primary_boot || review_first_pc[0] != primary_boot)
      tb_error("the primary did not restart at PBOOT");
    if (review_pc_written[1] != checker_boot || review_first_pc[1] != checker_boot)
      tb_error("the checker did not restart at BOOT");
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    run_cycles(3000);
    review_settle();
    if (review_x_leaked) begin
      $sformat(text, "store X reached the fabric memory in cycle %0d", review_x_leak_cycle);
      note(text);
      tb_error("a store of the failed epoch reached memory");
    end

    // Every device write reaches the device once
    writes = pair_slot[0].mem.device_writes;
    if (writes > 4096) writes = 4096;
    repeats = 0;
    for (first = 0; first < writes; first = first + 1)
      for (second = first + 1; second < writes; second = second + 1)
        if (pair_slot[0].mem.dev_log_addr[first] == pair_slot[0].mem.dev_log_addr[second] &&
            pair_slot[0].mem.dev_log_data[first] == pair_slot[0].mem.dev_log_data[second] &&
            pair_slot[0].mem.dev_log_strb[first] == pair_slot[0].mem.dev_log_strb[second])
          repeats = repeats + 1;
    $sformat(text, "%0d device writes at fabric 0, %0d sent twice", writes, repeats);
    note(text);
    if (repeats != 0) tb_error("a device write was sent twice");
    if (writes == 0) tb_error("no device write was made, so the case was not reached");

    // Skip the final pop count, because reads the device saw in the failed epoch are lost with it
    $sformat(text, "%0d device pops and %0d committed device loads", pair_slot[0].mem.device_pops,
             pair_slot[0].ref_model.committed_dld);
    note(text);
    check_device_pops = 1'b0;
  end
endtask

// A locked pair that stops retiring must still get its last store out
task automatic test_review_wfi_idle;
  integer idle_log2;
  integer words;
  integer open_lines;
  integer bound;
  reg [63:0] target;
  reg [63:0] last_retire;
  reg [63:0] reached;
  reg [63:0] limit;
  reg [39:0] flag_addr;
  reg [127:0] flag_data;
  reg [127:0] mask;
  reg [8*128-1:0] text;
  begin
    idle_log2 = 10;
    words = 64;
    setup_boot(0);
    pair_slot[0].mem.configure(seed, 10'd1000, 2, 24, 1'b1, 10'd0);
    core_program(0, 10'd110, 10'd40, 10'd30, 10'd10, 10'd0, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd30, 10'd10, 10'd0, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_IDLE), idle_log2);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    enter_lock(0, 5, words, 65536);
    run_cycles(3000);
    note("halting pair 0 after its last store");
    @(negedge clk);
    target = core_spec(0);
    if (core_spec(1) > target) target = core_spec(1);
    core_halt_at(0, target + 64'd64);
    core_halt_at(1, target + 64'd64);
    limit = cycle + 20000;
    while (!(core_quiet(0) && core_quiet(1))) begin
      @(posedge clk);
      review_wait_until(limit, "pair 0 did not go quiet");
    end
    last_retire = review_retire_cycle;
    flag_addr = review_w_addr;
    flag_data = review_w_data;
    mask = strb_bits(review_w_strb);
    open_lines = review_open_lines(0);
    $sformat(text, "last retire in cycle %0d, flag store at %h, %0d lines in the open epoch",
             last_retire, flag_addr, open_lines);
    note(text);
    limit = last_retire + (1 << idle_log2) + 20000;
    while (((pair_slot[0].mem.mem[flag_addr[15:4]] ^ flag_data) & mask) != 128'd0) begin
      @(posedge clk);
      review_wait_until(limit, "the flag never reached memory");
    end
    reached = cycle;
    bound = (1 << idle_log2) + words + 64 + waits_between(0, last_retire, reached) + 4 * open_lines +
        16;
    $sformat(text, "flag in memory in cycle %0d, %0d cycles after the last retire, bound %0d (2^%0d + N + 64 + waits + 4 x lines + 16)",
             reached, reached - last_retire, bound, idle_log2);
    note(text);
    if (reached - last_retire > bound)
      tb_error("the flag did not reach memory within the idle time and a checkpoint");
    if (reached - last_retire < (1 << idle_log2))
      tb_error("the flag left before the idle time, so the idle checkpoint was not what moved it");
    core_halt_at(0, 64'hFFFF_FFFF_FFFF_FFFF);
    core_halt_at(1, 64'hFFFF_FFFF_FFFF_FFFF);
    run_cycles(1000);
    expect_no_fault(0);
  end
endtask

// A mode request during a rollback is queued and runs after it
task automatic test_mode_during_rollback;
  reg [63:0] limit;
  reg [31:0] status;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    enter_lock(0, 4, 256, 4096);
    run_cycles(2000);
    core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd2, 1'b0);
    limit = cycle + 20000;
    while (core_flush_req[0] !== 1'b1) begin
      @(posedge clk);
      review_wait_until(limit, "no rollback started");
    end
    note("rollback running, requesting an exit");
    request_mode(0, `CPO_MODE_SPLIT);
    reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    $sformat(text, "STATUS 0x%08h right after the request", status);
    note(text);
    if (status[8:4] < `CPO_PH_RB_FLUSH || status[8:4] > `CPO_PH_RB_RELEASE)
      tb_error("the rollback was over before the request, so the case was not reached");
    else if (!status[12] || status[17:16] != `CPO_MODE_SPLIT)
      tb_error("STATUS does not show the exit queued during the rollback");
    wait_mode(0, `CPO_MODE_SPLIT, 100000);
    in_lock[0] = 1'b0;
    expect_counters(0, 1, 1, 1);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);
    run_cycles(2000);
  end
endtask

// An entry right after an exit, with the gate still draining under backpressure
task automatic test_exit_then_entry;
  integer iteration;
  integer words;
  integer skew;
  integer held;
  integer overhead;
  reg [63:0] request_cycle;
  reg [63:0] done_cycle;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    pair_slot[0].mem.configure(seed, 10'd300, 20, 60, 1'b1, 10'd300);
    core_program(0, 10'd110, 10'd40, 10'd200, 10'd100, 10'd0, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd200, 10'd100, 10'd0, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    enter_lock(0, 2, 64, 65536);
    for (iteration = 0; iteration < 3; iteration = iteration + 1) begin
      words = (iteration == 0) ? 64 : (iteration == 1) ? 256 : 512;
      skew = iteration * 7 + 2;
      run_cycles(3000);
      reg_write(pair_reg(0, `CPO_REG_IMAGE_WORDS), words);
      reg_write(pair_reg(0, `CPO_REG_SKEW), skew);
      exit_lock(0);
      ref_image_words(0, words);
      request_mode(0, `CPO_MODE_LOCK);
      request_cycle = apb_cycle;
      held = review_held_lines(0);
      wait_mode(0, `CPO_MODE_LOCK, 200000);
      in_lock[0] = 1'b1;
      done_cycle = release_cycle[0];
      overhead = (done_cycle - request_cycle - 1) - waits_between(0, request_cycle, done_cycle);
      $sformat(text, "entry, %0d lines held: request %0d, release %0d, waits %0d, overhead %0d, limit %0d",
               held, request_cycle, done_cycle, waits_between(0, request_cycle, done_cycle),
               overhead, 2 * words + 64);
      note(text);
      if (held == 0) tb_error("the gate was empty at the entry request, so the case was not reached");
      if (done_cycle <= request_cycle) tb_error("no entry release was seen");
      if (overhead > 2 * words + 64) tb_error("entry took longer than 2N + 64 cycles beyond waits");
      repeat (skew + 4) @(posedge clk);
      if (checker_release_cycle[0] != release_cycle[0] + skew)
        tb_error("the checker was not released skew cycles after the primary");
    end
    expect_no_fault(0);
  end
endtask

// Two store streams at full rate against a watermark
task automatic test_review_watermark(input integer percent);
  integer pair;
  integer limit_lines;
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    limit_lines = 176;
    review_wmark_lines = (percent * limit_lines) / 100;
    if (review_wmark_lines < 1) review_wmark_lines = 1;
    setup_boot(0);
    setup_boot(1);
    for (pair = 0; pair < 2; pair = pair + 1) begin
      core_program(pair * 2, 10'd0, 10'd0, 10'd500, 10'd300, 10'd0, 10'd0);
      core_program(pair * 2 + 1, 10'd0, 10'd0, 10'd500, 10'd300, 10'd0, 10'd0);
      reg_write(pair_reg(pair, `CPO_REG_WATERMARK), percent);
      reg_write(pair_reg(pair, `CPO_REG_TIMEOUT), 32'h1010_100C);
      reg_write(pair_reg(pair, `CPO_REG_IDLE), 32'd20);
    end
    enter_lock(0, 3, 64, 65536);
    enter_lock(1, 9, 64, 65536);
    review_watch_open = 1'b1;
    run_cycles(20000);
    review_watch_open = 1'b0;
    for (pair = 0; pair < 2; pair = pair + 1) begin
      reg_read(pair_reg(pair, `CPO_REG_CNT_CKPT), data);
      $sformat(text, "pair %0d: watermark %0d lines, %0d checkpoints, %0d started at or past it",
               pair, review_wmark_lines, review_ckpts[pair], review_wmark_hits[pair]);
      note(text);
      $sformat(text, "pair %0d: open lines at most %0d at a checkpoint start, %0d at any time, undrained %0d",
               pair, review_open_at_ckpt[pair], review_open_max[pair], review_held_max[pair]);
      note(text);
      if (review_wmark_hits[pair] < review_ckpts[pair])
        tb_error("a checkpoint started below the watermark with no other trigger pending");
      if (review_wmark_hits[pair] == 0) tb_error("no checkpoint started at the watermark");
      if (review_open_at_ckpt[pair] > review_wmark_lines + 16)
        tb_error("a checkpoint started more than 16 lines past the watermark");
      expect_no_fault(pair);
    end
  end
endtask

// A device read that forces a checkpoint while the gate is full
task automatic test_full_gate_device_read;
  reg [31:0] data;
  reg [63:0] limit;
  reg [63:0] full_cycle;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    pair_slot[0].mem.configure(seed, 10'd80, 20, 60, 1'b1, 10'd100);
    core_program(0, 10'd60, 10'd20, 10'd300, 10'd300, 10'd0, 10'd0);
    core_program(1, 10'd60, 10'd20, 10'd300, 10'd300, 10'd0, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    enter_lock(0, 5, 64, 65536);
    review_dev_held_max = 0;
    review_full_reads = 0;
    review_dev_wait_max = 0;
    review_watch_open = 1'b1;

    // Fill the gate with stores, then add device loads at a checkpoint, where both cores are held
    note("filling the gate through a slow fabric");
    limit = cycle + 60000;
    while (review_held_lines(0) < 240) begin
      @(posedge clk);
      review_wait_until(limit, "the gate never held 240 lines");
    end
    full_cycle = cycle;
    while (core_drain_ack[1:0] != 2'b11) begin
      @(posedge clk);
      review_wait_until(limit, "no checkpoint came while the gate was full");
    end
    $sformat(text, "240 lines held in cycle %0d, device loads start at the checkpoint in cycle %0d",
             full_cycle, cycle);
    note(text);
    core_program(0, 10'd60, 10'd20, 10'd300, 10'd300, 10'd60, 10'd0);
    core_program(1, 10'd60, 10'd20, 10'd300, 10'd300, 10'd60, 10'd0);
    limit = cycle + 100000;
    while (review_full_reads == 0) begin
      @(posedge clk);
      review_wait_until(limit, "no device read taken at a full gate was answered");
    end
    $sformat(text, "a device read taken with %0d lines held was answered in cycle %0d",
             review_dev_held_max, review_dev_r_cycle);
    note(text);
    run_cycles(5000);
    review_watch_open = 1'b0;
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), data);
    $sformat(text, "%0d checkpoints, at most %0d lines held when a device read was taken", data,
             review_dev_held_max);
    note(text);
    $sformat(text, "%0d device reads taken with 240 or more lines held, longest device read %0d cycles",
             review_full_reads, review_dev_wait_max);
    note(text);
    $sformat(text, "at most %0d lines taken and not yet drained", review_held_max[0]);
    note(text);
    expect_no_fault(0);
  end
endtask

// Run the test named by test_name if it belongs here
task automatic run_review_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "review_device_addr_flip": test_review_device_addr_flip();
      "review_entry_device_load": test_review_entry_device_load();
      "review_exit_after_rollback": test_review_exit_after_rollback();
      "review_exit_device_hold": test_review_exit_device_hold();
      "review_post_exit_writes": test_review_post_exit_writes();
      "review_fault_clear_contexts": test_review_fault_clear_contexts();
      "review_wfi_idle": test_review_wfi_idle();
      "mode_during_rollback": test_mode_during_rollback();
      "exit_then_entry": test_exit_then_entry();
      "watermark_25", "watermark_100":
      test_review_watermark(test_name == "watermark_25" ? 25 : 100);
      "full_gate_device_read": test_full_gate_device_read();
      default: found = 1'b0;
    endcase
  end
endtask
