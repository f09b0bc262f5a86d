// Hazard-path tests, included in tb_tests.svh

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Back-to-back register transfers and their results
reg [11:0] cover_addr[0:15];
reg cover_write[0:15];
reg [31:0] cover_data[0:15];
reg cover_refused[0:15];
reg [31:0] cover_rdata[0:15];

// Wait for a device read taken at a core port or issued at the pair's fabric port
task automatic cover_wait_device_ar(input integer core, input fabric, input integer limit,
                                    output reg [63:0] seen);
  reg [63:0] start;
  reg found;
  begin
    start = cycle;
    found = 1'b0;
    while (!found) begin
      @(posedge clk);
      if (fabric)
        found = m_axi_arvalid[core/2] && m_axi_arready[core/2] &&
            !m_axi_arcache[(core/2)*`CPO_CACHE_W+`CPO_CACHE_MODIFIABLE];
      else
        found = s_axi_arvalid[core] && s_axi_arready[core] &&
            !s_axi_arcache[core*`CPO_CACHE_W+`CPO_CACHE_MODIFIABLE];
      if (cycle - start > limit) fail("no device read was issued in time");
    end
    seen = cycle;
  end
endtask

// Follow a device read of the primary from its AR until the next rollback releases the pair
task automatic cover_follow_device_read(input integer core, output reg issued,
                                        output reg zero_answer);
  reg [63:0] start;
  reg rolling;
  reg released;
  begin
    start = cycle;
    issued = 1'b0;
    zero_answer = 1'b0;
    rolling = 1'b0;
    released = 1'b0;
    while (!released) begin
      @(posedge clk);
      if (m_axi_arvalid[core/2] && m_axi_arready[core/2] &&
          !m_axi_arcache[(core/2)*`CPO_CACHE_W+`CPO_CACHE_MODIFIABLE])
        issued = 1'b1;
      if (s_axi_rvalid[core] && s_axi_rready[core] &&
          s_axi_rid[core*`CPO_ID_W+:`CPO_ID_W] == `TB_DEV_RID && !issued)
        zero_answer = s_axi_rdata[core*`CPO_DATA_W+:`CPO_DATA_W] == '0 &&
            s_axi_rresp[core*`CPO_RESP_W+:`CPO_RESP_W] == 2'b00;
      if (core_flush_req[core]) rolling = 1'b1;
      released = rolling && !core_drain_req[core];
      if (cycle - start > 40000) fail("no rollback followed the injected checker read");
    end
  end
endtask

// Wait for one more rollback and the pair back in a steady mode
task automatic cover_wait_rollback(input integer pair, input [31:0] previous, input [1:0] mode);
  reg [31:0] after;
  begin
    wait_change(pair_reg(pair, `CPO_REG_CNT_ROLLBACK), previous, 40000, after);
    if (after != previous + 1) tb_error("more than one rollback followed a single divergence");
    wait_mode(pair, mode, 100000);
  end
endtask

// Run transfers back to back, each setup phase right after the previous access phase
task automatic cover_apb_back_to_back(input integer count);
  integer index;
  begin
    @(posedge clk);
    for (index = 0; index < count; index = index + 1) begin
      s_apb_psel <= 1'b1;
      s_apb_penable <= 1'b0;
      s_apb_pwrite <= cover_write[index];
      s_apb_paddr <= cover_addr[index];
      s_apb_pwdata <= cover_data[index];
      s_apb_pstrb <= 4'hF;
      @(posedge clk);
      s_apb_penable <= 1'b1;
      @(posedge clk);
      cover_rdata[index] = s_apb_prdata;
      if (s_apb_pready !== 1'b1) tb_error("PREADY low in a back-to-back access phase");
      if (s_apb_pslverr !== cover_refused[index]) begin
        $display("[%0d] transfer %0d at 0x%03h: PSLVERR %b, expected %b", cycle, index,
                 cover_addr[index], s_apb_pslverr, cover_refused[index]);
        tb_error("PSLVERR differs from the register map in a back-to-back transfer");
      end
    end
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    @(posedge clk);
  end
endtask

// Register transfers back to back, checked against the register map
task automatic test_cover_back_to_back;
  reg [31:0] expected[0:15];
  reg [31:0] mask[0:15];
  integer index;
  integer round;
  reg [8*128-1:0] text;
  begin
    for (round = 0; round < 2; round = round + 1) begin
      // Build the sequence, alternating writes and reads of pair 1's settings
      for (index = 0; index < 16; index = index + 1) begin
        cover_write[index] = 1'b0;
        cover_data[index] = 32'd0;
        cover_refused[index] = 1'b0;
        expected[index] = 32'd0;
        mask[index] = 32'd0;
      end
      cover_addr[0] = pair_reg(1, `CPO_REG_SKEW);
      cover_write[0] = 1'b1;
      cover_data[0] = 5 + round * 6;
      cover_addr[1] = pair_reg(1, `CPO_REG_SKEW);
      expected[1] = cover_data[0];
      mask[1] = 32'hFFFF_FFFF;
      cover_addr[2] = `CPO_REG_ID;
      expected[2] = `CPO_ID_VALUE;
      mask[2] = 32'hFFFF_FFFF;
      cover_addr[3] = `CPO_REG_CYCLE;
      cover_addr[4] = `CPO_REG_CYCLE;
      cover_addr[5] = pair_reg(1, `CPO_REG_INTERVAL);
      cover_write[5] = 1'b1;
      cover_data[5] = 1000 + round * 24000;
      cover_addr[6] = pair_reg(1, `CPO_REG_INTERVAL);
      expected[6] = cover_data[5];
      mask[6] = 32'hFFFF_FFFF;
      cover_addr[7] = `CPO_REG_VERSION;
      expected[7] = `CPO_VERSION_VALUE;
      mask[7] = 32'hFFFF_FFFF;
      cover_addr[8] = pair_reg(1, `CPO_REG_MODE_REQ);
      cover_write[8] = 1'b1;
      cover_data[8] = 32'd3;
      cover_refused[8] = 1'b1;
      cover_addr[9] = pair_reg(1, `CPO_REG_SKEW);
      cover_write[9] = 1'b1;
      cover_data[9] = 32'd17;
      cover_refused[9] = 1'b1;
      cover_addr[10] = pair_reg(1, `CPO_REG_SKEW);
      expected[10] = cover_data[0];
      mask[10] = 32'hFFFF_FFFF;
      cover_addr[11] = pair_reg(1, `CPO_REG_CNT_REFUSED);
      expected[11] = 32'd0;
      mask[11] = 32'hFFFF_FFFF;
      cover_addr[12] = pair_reg(1, `CPO_REG_STATUS);
      expected[12] = {23'd0, `CPO_PH_SPLIT, 2'd0, `CPO_MODE_SPLIT};
      mask[12] = 32'h0013_11F3;
      cover_addr[13] = pair_reg(1, `CPO_REG_IMAGE_WORDS);
      cover_write[13] = 1'b1;
      cover_data[13] = 32'd64 << round;
      cover_addr[14] = pair_reg(1, `CPO_REG_IMAGE_WORDS);
      expected[14] = cover_data[13];
      mask[14] = 32'hFFFF_FFFF;
      cover_addr[15] = `CPO_REG_FAULT_SUMMARY;
      expected[15] = {28'd0, `CPO_FAULT_OK, 2'b00};
      mask[15] = 32'hFFFF_FFFF;

      // Run it and compare every read with the map
      $sformat(text, "round %0d: 16 register transfers back to back", round);
      note(text);
      cover_apb_back_to_back(16);
      for (index = 0; index < 16; index = index + 1)
        if (!cover_write[index] && (cover_rdata[index] & mask[index]) !== (expected[index] & mask[index])) begin
          $display("[%0d] transfer %0d at 0x%03h read 0x%08h, expected 0x%08h under 0x%08h", cycle,
                   index, cover_addr[index], cover_rdata[index], expected[index], mask[index]);
          tb_error("a back-to-back read differs from the register map");
        end

      // Reads of CYCLE in consecutive access phases are two cycles apart
      if (cover_rdata[4] - cover_rdata[3] != 32'd2) begin
        $display("[%0d] CYCLE read 0x%08h then 0x%08h", cycle, cover_rdata[3], cover_rdata[4]);
        tb_error("back-to-back CYCLE reads are not two cycles apart");
      end
    end

    // Take the written settings into an entry and back out
    setup_boot(1);
    ref_image_words(1, 128);
    note("pair 1 entering lock with the settings written back to back");
    request_mode(1, `CPO_MODE_LOCK);
    wait_mode(1, `CPO_MODE_LOCK, 200000);
    in_lock[1] = 1'b1;
    repeat (15) @(posedge clk);
    if (checker_release_cycle[1] != release_cycle[1] + 11)
      tb_error("the skew written back to back was not the one in use");
    run_cycles(3000);
    expect_no_fault(1);
  end
endtask

// A mode request taken while a rollback restores the image
task automatic test_cover_request_in_restore;
  reg [31:0] status;
  reg [31:0] rollbacks;
  reg [63:0] limit;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    enter_lock(0, 3, 512, 4096);
    run_cycles(2000);
    reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);
    core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd7, 1'b0);

    // Poll the phase until the restore runs
    limit = cycle + 20000;
    status = 32'd0;
    while (status[8:4] != `CPO_PH_RB_RESTORE) begin
      reg_read(pair_reg(0, `CPO_REG_STATUS), status);
      if (cycle > limit) fail("no rollback reached its restore phase");
    end
    note("restore running, requesting an exit");
    request_mode(0, `CPO_MODE_SPLIT);
    reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    $sformat(text, "STATUS 0x%08h right after the request", status);
    note(text);
    if (status[8:4] != `CPO_PH_RB_RESTORE && status[8:4] != `CPO_PH_RB_RELEASE)
      tb_error("the restore was over before the request, so the case was not reached");
    if (!status[12] || status[17:16] != `CPO_MODE_SPLIT)
      tb_error("STATUS does not show the exit queued during the restore");

    // Expect the rollback to finish and the exit to follow
    wait_mode(0, `CPO_MODE_SPLIT, 100000);
    in_lock[0] = 1'b0;
    expect_counters(0, 1, 1, rollbacks + 1);
    reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);
    run_cycles(2000);
  end
endtask

// A checker read injected around the issue of a device read, so that some rollbacks
// start while the read passes from the gate to the log
task automatic test_cover_discard_answer;
  integer offset;
  integer skew;
  integer discarded;
  reg issued;
  reg zero_answer;
  reg [31:0] rollbacks;
  reg [63:0] taken;
  reg [8*128-1:0] text;
  begin
    skew = 3;
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd30, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd30, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    enter_lock(0, skew, 64, 256);
    discarded = 0;
    for (offset = 0; offset < 12; offset = offset + 1) begin
      run_cycles(1500);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks);

      // Diverge the checker a set number of cycles after the primary's device read
      cover_wait_device_ar(0, 1'b0, 20000, taken);
      core_inject(1, `TB_INJ_EXTRA_AR, taken + skew + offset, 10'd0, 6'd0, 1'b0);
      cover_follow_device_read(0, issued, zero_answer);
      if (core_inj_count(1) == 0) tb_error("the injected checker read found no opportunity");
      $sformat(text, "offset %0d: device read taken in cycle %0d, %0s", offset, taken,
               issued ? "issued to the fabric before the rollback" :
               zero_answer ? "answered with zero data in the rollback and never issued" :
               "neither issued nor answered");
      note(text);
      if (!issued && !zero_answer)
        tb_error("a device read cut by a rollback was neither issued nor answered with zero data");
      if (!issued && zero_answer) discarded = discarded + 1;
      cover_wait_rollback(0, rollbacks, `CPO_MODE_LOCK);
    end
    if (discarded == 0) tb_error("no device read met the rollback before its issue");
    expect_no_fault(0);
  end
endtask

// Check a restore writes words 0 to N-1 into both cores at once, in order
task automatic cover_check_restore(input integer pair, input integer words);
  integer written;
  reg [63:0] start;
  begin
    written = 0;
    start = cycle;
    while (written < words) begin
      @(posedge clk);
      if (core_st_valid[pair*2] && core_st_ready[pair*2] && core_st_write[pair*2] &&
          core_st_addr[pair*2*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W] < words) begin
        if (!(core_st_valid[pair*2+1] && core_st_ready[pair*2+1] && core_st_write[pair*2+1]) ||
            core_st_addr[pair*2*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W] !=
            core_st_addr[(pair*2+1)*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W] ||
            core_st_wdata[pair*2*`CPO_ST_DATA_W+:`CPO_ST_DATA_W] !=
            core_st_wdata[(pair*2+1)*`CPO_ST_DATA_W+:`CPO_ST_DATA_W])
          tb_error("a restore word did not reach both cores in the same cycle");
        if (core_st_addr[pair*2*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W] != written)
          tb_error("restore words out of order");
        written = written + 1;
      end
      if (cycle - start > 20000) fail("the restore did not write every image word");
    end
  end
endtask

// Let both cores of pair 0 finish a flush in the cycle after they see it, which a core with
// nothing left to clean may do; the models otherwise take 64 cycles
task automatic cover_fast_flush;
  begin
    core_slot[0].core.flushing = 1'b1;
    core_slot[0].core.flush_clean = 1'b1;
    core_slot[0].core.flush_timer = 0;
    core_slot[1].core.flushing = 1'b1;
    core_slot[1].core.flush_clean = 1'b1;
    core_slot[1].core.flush_timer = 0;
  end
endtask

// Enter lock on pair 0, request an exit while a slow device read is at the fabric, and let the checker
// miss the read's R beat, which the comparator flags during or after the exit's compare
task automatic cover_exit_over_device_read(input integer latency, input integer delay,
                                           input fast_flush, output integer rollbacks,
                                           output integer checkpoints);
  reg [31:0] rollbacks_before;
  reg [31:0] checkpoints_before;
  reg [31:0] value;
  reg [63:0] issued;
  reg done;
  begin
    pair_slot[0].mem.dev_latency = latency;
    enter_lock(0, 2, 64, 65536);
    run_cycles(300);
    reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), rollbacks_before);
    cover_wait_device_ar(0, 1'b1, 20000, issued);
    core_inject(1, `TB_INJ_RREADY, cycle, 10'd0, 6'd0, 1'b0);
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), checkpoints_before);
    repeat (delay) @(posedge clk);
    request_mode(0, `CPO_MODE_SPLIT);

    // Wait for split mode, speeding up a rollback flush if asked
    done = 1'b0;
    fork
      begin
        wait_mode(0, `CPO_MODE_SPLIT, 100000);
        done = 1'b1;
      end
      while (!done) begin
        @(posedge clk);
        if (fast_flush && core_flush_req[0] && !core_flush_ack[0] &&
            !core_slot[0].core.flush_done) begin
          @(negedge clk);
          cover_fast_flush();
        end
      end
    join
    in_lock[0] = 1'b0;
    pair_slot[0].mem.dev_latency = 0;
    reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), value);
    rollbacks = value - rollbacks_before;
    reg_read(pair_reg(0, `CPO_REG_CNT_CKPT), value);
    checkpoints = value - checkpoints_before;
    if (core_inj_count(1) == 0) tb_error("the checker never saw the device read's R beat");
  end
endtask

// Exits whose compare meets the checker's missed R beat, with a rollback flush that ends
// at once, so the restore is requested while the compare's last state reads drain
task automatic test_cover_restore_latched;
  integer latency;
  integer rollbacks;
  integer checkpoints;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd0, 10'd0, 10'd60, 10'd20, 10'd40, 10'd0);
    core_program(1, 10'd0, 10'd0, 10'd60, 10'd20, 10'd40, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    for (latency = 20; latency <= 44; latency = latency + 8) begin
      cover_exit_over_device_read(latency, 0, 1'b1, rollbacks, checkpoints);
      $sformat(text, "device latency %0d: %0d rollbacks, %0d checkpoints in the exit", latency,
               rollbacks, checkpoints);
      note(text);
      if (rollbacks != 1) tb_error("a mismatch in the exit's compare did not roll back once");
      if (checkpoints != 1) tb_error("the exit did not end with exactly one checkpoint");
      run_cycles(500);
    end
    expect_no_fault(0);
  end
endtask

// Exits whose compare ends while the comparator flags the checker's missed R beat, swept a
// cycle at a time from a flag inside the compare to one after the commit. The exit request is
// also delayed a cycle at a time, because the compare's start moves with the program's state.
task automatic test_cover_commit_cancel(input integer first, input integer last,
                                        input integer delays);
  integer step;
  integer delay;
  integer latency;
  integer rollbacks;
  integer checkpoints;
  integer rolled;
  integer committed;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd0, 10'd0, 10'd60, 10'd20, 10'd40, 10'd0);
    core_program(1, 10'd0, 10'd0, 10'd60, 10'd20, 10'd40, 10'd0);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd7);
    rolled = 0;
    committed = 0;
    for (step = 0; step < (last - first + 1) * delays; step = step + 1) begin
      latency = first + step / delays;
      delay = step % delays;
      cover_exit_over_device_read(latency, delay, 1'b0, rollbacks, checkpoints);
      $sformat(text, "device latency %0d, exit %0d cycles later: %0d rollbacks, %0d checkpoints",
               latency, delay, rollbacks, checkpoints);
      note(text);
      if (rollbacks > 1) tb_error("one missed R beat rolled back more than once");
      if (checkpoints != 1) tb_error("the exit did not end with exactly one checkpoint");
      if (rollbacks == 1) rolled = rolled + 1;
      else committed = committed + 1;
      run_cycles(500);
    end
    $sformat(text, "%0d exits rolled back once, %0d committed at the first compare", rolled,
             committed);
    note(text);
    if (rolled == 0) tb_error("no flag in the sweep came early enough to roll back");
    expect_no_fault(0);
  end
endtask

// Run the test named by test_name if it belongs here
task automatic run_cover_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "cover_back_to_back": test_cover_back_to_back();
      "cover_request_in_restore": test_cover_request_in_restore();
      "cover_discard_answer": test_cover_discard_answer();
      "cover_restore_latched": test_cover_restore_latched();
      "cover_commit_cancel": test_cover_commit_cancel(52, 60, 4);
      "cover_exit_sweep": test_cover_commit_cancel(44, 69, 1);
      default: found = 1'b0;
    endcase
  end
endtask
