// Device-read log, self-test, register and fault-record tests, included in tb_tests.svh

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Port observations of pair 0 for these tests
reg log_irq_toggle;
reg [63:0] log_irq_rng;
integer log_toggles_verify;
integer log_toggles_compare;
integer log_dev_aw_core[0:1];
integer log_dev_b_fabric[0:1];
integer log_snap[0:127];
integer log_snap_head[0:1];
integer log_snap_tail[0:1];
integer log_last_snap[0:1];
reg log_last_aw_lock[0:1];
integer log_pairs_lock;
integer log_pairs_split;
integer log_pairs_across;
integer log_pairs_held;
integer log_pairs_across_held;
integer log_order_errors;
reg log_dev_out;
reg log_dev_straddle;
integer log_inflight_popped;
reg [39:0] log_max_value;
reg log_fab_dev_out;
integer log_fab_dev_reads;
integer log_crossings;
integer log_last_commits;
reg [63:0] log_cross_cycle;
integer log_st_reads0;
integer log_st_reads1;
integer log_st_writes1;
integer log_reads_mark;
integer log_reads_last;
reg [63:0] log_word0[0:3];
reg log_watch_pc;
reg [3:0] log_pc_armed;
reg [3:0] log_drain_prev;
reg log_trace;
reg [3:0] log_trace_last;
reg [3:0] log_pc_seen;
reg [63:0] log_first_pc[0:3];
reg [3:0] log_idle_hist[0:255];
integer log_idle_all;
integer log_idle_any;
reg [63:0] log_both_ack_cycle;
reg [1:0] log_ack_last;
reg log_flush_last;
reg log_drain_last;

initial begin
  log_irq_toggle = 1'b0;
  log_irq_rng = 64'd0;
  log_toggles_verify = 0;
  log_toggles_compare = 0;
  log_dev_aw_core[0] = 0;
  log_dev_aw_core[1] = 0;
  log_dev_b_fabric[0] = 0;
  log_dev_b_fabric[1] = 0;
  log_snap_head[0] = 0;
  log_snap_head[1] = 0;
  log_snap_tail[0] = 0;
  log_snap_tail[1] = 0;
  log_last_snap[0] = 0;
  log_last_snap[1] = 0;
  log_last_aw_lock[0] = 1'b0;
  log_last_aw_lock[1] = 1'b0;
  log_pairs_lock = 0;
  log_pairs_split = 0;
  log_pairs_across = 0;
  log_pairs_held = 0;
  log_pairs_across_held = 0;
  log_order_errors = 0;
  log_dev_out = 1'b0;
  log_dev_straddle = 1'b0;
  log_inflight_popped = 0;
  log_max_value = 40'd0;
  log_fab_dev_out = 1'b0;
  log_fab_dev_reads = 0;
  log_crossings = 0;
  log_last_commits = 0;
  log_cross_cycle = 64'd0;
  log_st_reads0 = 0;
  log_st_reads1 = 0;
  log_st_writes1 = 0;
  log_reads_mark = 0;
  log_reads_last = 0;
  log_watch_pc = 1'b0;
  log_pc_seen = 4'd0;
  log_pc_armed = 4'd0;
  log_drain_prev = 4'd0;
  log_trace = 1'b0;
  log_trace_last = 4'd0;
  log_idle_all = 0;
  log_idle_any = 0;
  log_both_ack_cycle = 64'd0;
  log_ack_last = 2'b00;
  log_flush_last = 1'b0;
  log_drain_last = 1'b0;
end

function automatic log_is_device(input [39:0] addr);
  log_is_device = addr >= `TB_DEV_BASE && addr < `TB_DEV_BASE + `TB_DEV_BYTES;
endfunction

// Follow device accesses, state transfers and idle lanes of pair 0
always @(posedge clk) begin : log_monitor
  integer core;
  integer slot;
  reg [63:0] value;
  reg [3:0] idle;
  if (rst_n) begin
    // Device writes and reads at the core ports
    for (core = 0; core < 2; core = core + 1) begin
      if (s_axi_awvalid[core] && s_axi_awready[core] &&
          !s_axi_awcache[core*4+`CPO_CACHE_MODIFIABLE] &&
          !(core == 1 && pair_slot[0].ref_model.control_wt[1])) begin
        log_dev_aw_core[core] = log_dev_aw_core[core] + 1;
        log_last_aw_lock[core] = pair_slot[0].ref_model.control_wt[0];
      end
      if (s_axi_arvalid[core] && s_axi_arready[core] &&
          !s_axi_arcache[core*4+`CPO_CACHE_MODIFIABLE] &&
          !(core == 1 && pair_slot[0].ref_model.control_wt[1])) begin
        if (log_dev_aw_core[core] > log_last_snap[core]) begin
          if (pair_slot[0].ref_model.control_wt[0]) log_pairs_lock = log_pairs_lock + 1;
          else if (log_last_aw_lock[core]) log_pairs_across = log_pairs_across + 1;
          else log_pairs_split = log_pairs_split + 1;
          if (log_dev_b_fabric[core] < log_dev_aw_core[core]) begin
            log_pairs_held = log_pairs_held + 1;
            if (!pair_slot[0].ref_model.control_wt[0] && log_last_aw_lock[core]) begin
              log_pairs_across_held = log_pairs_across_held + 1;
              $display("[%0d] log: core%0d status read after the exit while its doorbell is still in the gate",
                       cycle, core);
            end
          end
        end
        log_last_snap[core] = log_dev_aw_core[core];
        log_snap[core*64+log_snap_tail[core]%64] = log_dev_aw_core[core];
        log_snap_tail[core] = log_snap_tail[core] + 1;
      end
    end

    // Device accesses at the fabric port
    if (m_axi_bvalid[0] && m_axi_bready[0] && m_axi_bid[5:0] == `TB_DEV_WID)
      log_dev_b_fabric[m_axi_bid[6]] = log_dev_b_fabric[m_axi_bid[6]] + 1;
    if (m_axi_arvalid[0] && m_axi_arready[0] && log_is_device(m_axi_araddr[39:0])) begin
      core = m_axi_arid[6];
      log_fab_dev_out = 1'b1;
      log_fab_dev_reads = log_fab_dev_reads + 1;
      if (log_snap_head[core] != log_snap_tail[core]) begin
        slot = core * 64 + log_snap_head[core] % 64;
        if (log_dev_b_fabric[core] < log_snap[slot]) begin
          $display("[%0d] log: device read of core%0d at the fabric after %0d device write responses, %0d older writes",
                   cycle, core, log_dev_b_fabric[core], log_snap[slot]);
          log_order_errors = log_order_errors + 1;
        end
        log_snap_head[core] = log_snap_head[core] + 1;
      end
    end
    if (m_axi_rvalid[0] && m_axi_rready[0] && m_axi_rid[5:0] == `TB_DEV_RID)
      log_fab_dev_out = 1'b0;
    if (pair_slot[0].ref_model.commits != log_last_commits) begin
      if (log_fab_dev_out) begin
        log_crossings = log_crossings + 1;
        log_cross_cycle = cycle;
      end
      log_last_commits = pair_slot[0].ref_model.commits;
    end

    // Device reads of the primary that straddle a rollback, and device values seen
    if (core_flush_req[0] && !log_flush_last && log_dev_out &&
        pair_slot[0].ref_model.control_wt[0])
      log_dev_straddle = 1'b1;
    log_flush_last = core_flush_req[0];
    if (s_axi_arvalid[0] && s_axi_arready[0] && !s_axi_arcache[`CPO_CACHE_MODIFIABLE])
      log_dev_out = 1'b1;
    for (core = 0; core < 2; core = core + 1)
      if (s_axi_rvalid[core] && s_axi_rready[core] && s_axi_rid[core*6+:6] == `TB_DEV_RID) begin
        value = s_axi_rdata[core*128+:64] | s_axi_rdata[core*128+64+:64];
        if (value != 64'd0 && value[39:0] > log_max_value) log_max_value = value[39:0];
        if (core == 0) begin
          if (log_dev_straddle && value != 64'd0) log_inflight_popped = log_inflight_popped + 1;
          log_dev_out = 1'b0;
          log_dev_straddle = 1'b0;
        end
      end

    // State transfers
    if (core_st_valid[0] && core_st_ready[0] && !core_st_write[0])
      log_st_reads0 = log_st_reads0 + 1;
    if (core_st_valid[1] && core_st_ready[1] && !core_st_write[1])
      log_st_reads1 = log_st_reads1 + 1;
    if (core_st_valid[1] && core_st_ready[1] && core_st_write[1] && core_st_addr[19:10] < 10'd512)
      log_st_writes1 = log_st_writes1 + 1;
    for (core = 0; core < 4; core = core + 1)
      if (core_st_valid[core] && core_st_ready[core] && core_st_write[core] &&
          core_st_addr[core*10+:10] == 10'd0)
        log_word0[core] = core_st_wdata[core*64+:64];
    if (!core_drain_req[0] && log_drain_last) begin
      log_reads_last = log_st_reads0 - log_reads_mark;
      log_reads_mark = log_st_reads0;
    end
    if (core_drain_req[0] && !log_drain_last) log_ack_last = 2'b00;
    if (core_drain_ack[0] && core_drain_ack[1] && log_ack_last != 2'b11)
      log_both_ack_cycle = cycle;
    log_ack_last = core_drain_ack[1:0];
    log_drain_last = core_drain_req[0];

    // First retired PC of each core after its next release
    for (core = 0; core < 4; core = core + 1) begin
      if (log_watch_pc && log_pc_armed[core] && !log_pc_seen[core] && core_ret_valid[core*6]) begin
        log_first_pc[core] = core_ret_pc[core*6*64+:64];
        log_pc_seen[core] = 1'b1;
      end
      if (!log_watch_pc) log_pc_armed[core] = 1'b0;
      else if (!core_drain_req[core] && log_drain_prev[core]) log_pc_armed[core] = 1'b1;
    end
    log_drain_prev = core_drain_req;

    // Print the handshakes of pair 0 as they change
    if (log_trace && {core_flush_req[1:0], core_drain_req[1:0]} != log_trace_last)
      $display("[%0d] log: pair 0 drain_req %b drain_ack %b flush_req %b flush_ack %b fault_o %b", cycle,
               core_drain_req[1:0], core_drain_ack[1:0], core_flush_req[1:0], core_flush_ack[1:0], fault_o);
    if (log_trace && m_axi_arvalid[0] && log_is_device(m_axi_araddr[39:0]))
      $display("[%0d] log: fabric 0 device AR id %h addr %h ready %b", cycle, m_axi_arid[6:0],
               m_axi_araddr[39:0], m_axi_arready[0]);
    log_trace_last = {core_flush_req[1:0], core_drain_req[1:0]};

    // Payload lanes of the primary idle in this cycle: AW, W, AR, retire
    idle = {core_ret_valid[5:0] == 6'd0, !s_axi_arvalid[0], !s_axi_wvalid[0], !s_axi_awvalid[0]};
    log_idle_hist[cycle%256] = idle;
    if (idle == 4'hF && !core_drain_req[0]) log_idle_all = log_idle_all + 1;
    if (idle != 4'h0) log_idle_any = log_idle_any + 1;

    // Toggle the interrupt levels of both cores of pair 0
    if (log_irq_toggle) begin
      log_irq_rng = xorshift64(log_irq_rng);
      if (log_irq_rng[2:0] == 3'd0) begin
        irq_i[log_irq_rng[5:3]] <= !irq_i[log_irq_rng[5:3]];
        if (core_st_valid[0] && !core_st_write[0]) begin
          if (in_lock[0]) log_toggles_compare = log_toggles_compare + 1;
          else log_toggles_verify = log_toggles_verify + 1;
        end
      end
    end
  end
end

// Fault record of a pair, fault_o and the summary
task automatic log_expect_fault(input integer pair, input [3:0] cause, input [31:0] detail,
                                input [31:0] detail_mask, input integer count);
  reg [8*128-1:0] text;
  reg [31:0] data;
  begin
    reg_read(pair_reg(pair, `CPO_REG_FAULT_CAUSE), data);
    $sformat(text, "pair %0d FAULT_CAUSE 0x%08h, expected 0x%08h", pair, data, {1'b1, 27'd0, cause});
    note(text);
    if (data != {1'b1, 27'd0, cause}) tb_error("FAULT_CAUSE differs from the provoked cause");
    reg_read(pair_reg(pair, 8'h64), data);
    $sformat(text, "pair %0d FAULT_DETAIL 0x%08h, expected 0x%08h under mask 0x%08h", pair, data,
             detail, detail_mask);
    note(text);
    if ((data & detail_mask) != (detail & detail_mask)) tb_error("FAULT_DETAIL differs from the expected detail");
    reg_expect(pair_reg(pair, 8'h68), count, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, 8'h04), {11'd0, 1'b1, 11'd0, 5'd16, 2'd0, 2'd2}, 32'h0010_01F3);
    reg_expect(12'h00C, {28'd0, 2'b10, pair == 1, pair == 0}, 32'h0000_000F);
    if (fault_o !== 2'b10) tb_error("fault_o is not 2'b10 while a fault record is held");
    if (core_drain_req[pair*2+:2] != 2'b11) tb_error("the faulted pair does not hold both cores drained");
  end
endtask

// Clear a fault and check that the cores restart at PBOOT and BOOT in split mode
task automatic log_clear_restart(input integer pair, input [63:0] primary_boot,
                                 input [63:0] checker_boot);
  reg [8*128-1:0] text;
  reg [63:0] primary_word;
  reg [63:0] checker_word;
  begin
    log_word0[pair*2] = 64'hFFFF_FFFF_FFFF_FFFF;
    log_word0[pair*2+1] = 64'hFFFF_FFFF_FFFF_FFFF;
    log_pc_seen = 4'd0;
    log_watch_pc = 1'b1;
    note("writing FAULT_CLEAR");
    reg_write(pair_reg(pair, 8'h6C), 32'd1);
    repeat (3) @(posedge clk);
    if (fault_ok_cycle != apb_cycle + 64'd1)
      tb_error("fault_o did not return to 2'b01 in the cycle after the clear write");
    wait_mode(pair, `CPO_MODE_SPLIT, 100000);
    in_lock[pair] = 1'b0;
    reg_expect(pair_reg(pair, 8'h60), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, 8'h64), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, 8'h68), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(pair, 8'h04), 32'd0, 32'hFFFF_FFFF);
    repeat (400) @(posedge clk);
    $sformat(text, "after the clear: primary PC word 0x%016h, first retired 0x%016h", log_word0[pair*2],
             log_first_pc[pair*2]);
    note(text);
    $sformat(text, "after the clear: checker PC word 0x%016h, first retired 0x%016h", log_word0[pair*2+1],
             log_first_pc[pair*2+1]);
    note(text);
    if (log_word0[pair*2] != primary_boot) tb_error("the primary PC was not written with PBOOT at the clear");
    if (log_word0[pair*2+1] != checker_boot) tb_error("the checker PC was not written with BOOT at the clear");
    if (!log_pc_seen[pair*2] || log_first_pc[pair*2] != primary_boot)
      tb_error("the primary did not restart at PBOOT");
    if (!log_pc_seen[pair*2+1] || log_first_pc[pair*2+1] != checker_boot)
      tb_error("the checker did not restart at BOOT");
    primary_word = (pair == 0) ? core_slot[0].core.control_word : core_slot[2].core.control_word;
    checker_word = (pair == 0) ? core_slot[1].core.control_word : core_slot[3].core.control_word;
    if (primary_word[`CPO_CTRL_WRITE_THROUGH] || checker_word[`CPO_CTRL_WRITE_THROUGH])
      tb_error("a control word was not cleared by the fault clear");
    log_watch_pc = 1'b0;
  end
endtask

task automatic log_set_boot(input integer pair, input [63:0] primary_boot, input [63:0] checker_boot);
  begin
    reg_write(pair_reg(pair, 8'h20), checker_boot[31:0]);
    reg_write(pair_reg(pair, 8'h24), checker_boot[63:32]);
    reg_write(pair_reg(pair, 8'h28), primary_boot[31:0]);
    reg_write(pair_reg(pair, 8'h2C), primary_boot[63:32]);
  end
endtask

// Move both cores of pair 0 to another code region while they wait for release
task automatic log_move_region(input [1:0] region);
  reg [63:0] pc;
  begin
    pc = core_slot[0].core.image[`TB_W_PC];
    pc = `TB_CODE_BASE + {46'd0, region, 16'd0} + {52'd0, pc[11:0]};
    core_slot[0].core.image[`TB_W_PC] = pc;
    core_slot[1].core.image[`TB_W_PC] = pc;
  end
endtask

// Wait for the rollback restore of pair 0 to write its last word into the primary
task automatic log_wait_restore_end(input integer words, input integer limit);
  reg [63:0] start;
  reg done;
  begin
    start = cycle;
    done = 1'b0;
    while (!core_flush_req[0]) begin
      @(posedge clk);
      if (cycle - start > limit) fail("no rollback flush was seen");
    end
    while (!done) begin
      @(posedge clk);
      if (core_st_valid[0] && core_st_ready[0] && core_st_write[0] && core_st_addr[9:0] == words - 1)
        done = 1'b1;
      if (cycle - start > limit) fail("the rollback restore did not finish");
    end
  end
endtask

// Device pops of pair 0 against the reference model and the values the cores saw
task automatic log_check_pops(input integer extra);
  reg [8*128-1:0] text;
  integer expected;
  begin
    expected = pair_slot[0].ref_model.committed_dld + extra;
    $sformat(text, "device pops %0d, committed device loads %0d, uncommitted pops predicted %0d, highest value seen %0d",
             pair_slot[0].mem.device_pops, pair_slot[0].ref_model.committed_dld, extra, log_max_value);
    note(text);
    if (pair_slot[0].mem.device_pops != expected)
      tb_error("the device was popped a number of times other than predicted");
    if (pair_slot[0].mem.device_pops != log_max_value)
      tb_error("a device pop never reached a core");
  end
endtask

// A replayed device read that goes to another address
task automatic test_replay_diverge;
  reg [8*128-1:0] text;
  reg [63:0] start;
  reg [63:0] moved;
  integer discarded;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd40, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd40, 10'd0);
    log_set_boot(0, `TB_CODE_BASE + 64'h340, `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h5C0);
    enter_lock(0, 3, 64, 4096);
    run_cycles(2000);
    note("waiting for two device loads in the open epoch");
    start = cycle;
    while (pair_slot[0].ref_model.pending_dld < 2) begin
      @(posedge clk);
      if (cycle - start > 50000) fail("no epoch with two device loads");
    end
    $sformat(text, "%0d device loads retired in the open epoch, diverging the checker",
             pair_slot[0].ref_model.pending_dld);
    note(text);
    core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd7, 1'b0);
    log_wait_restore_end(64, 20000);
    @(negedge clk);
    moved = cycle;
    note("moving both cores to code region 2 before the release, so that the replay reads other addresses");
    log_move_region(2'd2);
    discarded = pair_slot[0].ref_model.discarded_dld;
    wait_fault(40000);
    $sformat(text, "rollback released in cycle %0d, fault in cycle %0d, discarded device loads %0d, in flight %0d",
             release_cycle[0], fault_cycle, discarded, log_inflight_popped);
    note(text);
    if (release_cycle[0] <= moved) tb_error("the release came before the cores were moved");
    log_expect_fault(0, `CPO_CAUSE_REPLAY_DIVERGE, `CPO_PH_LOCK, 32'h0000_001F, 1);
    run_cycles(2000);
    log_check_pops(discarded + log_inflight_popped);
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd0, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd0, 10'd0);
    log_clear_restart(0, `TB_CODE_BASE + 64'h340, `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h5C0);
    run_cycles(2000);
    check_device_pops = 1'b0;
    halt_all();
    wait_quiet(60000);
    wait_fabric_idle(200000);
    log_check_pops(discarded + log_inflight_popped);
    expect_no_fault(0);
  end
endtask

// A slow device read across a checkpoint, then a rollback that replays it
task automatic test_slow_device_ckpt;
  integer iteration;
  integer crossings;
  integer pops;
  reg [31:0] count;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd16, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd16, 10'd0);
    pair_slot[0].mem.dev_latency = 300;
    reg_write(pair_reg(0, 8'h14), 32'd7);
    enter_lock(0, 2, 64, 256);
    for (iteration = 0; iteration < 2; iteration = iteration + 1) begin
      crossings = log_crossings;
      start = cycle;
      while (log_crossings == crossings) begin
        @(posedge clk);
        if (cycle - start > 300000) fail("no checkpoint committed while a device read was at the fabric");
      end
      pops = pair_slot[0].mem.device_pops;
      $sformat(text, "checkpoint committed in cycle %0d with a device read at the fabric, %0d pops so far",
               log_cross_cycle, pops);
      note(text);
      reg_read(pair_reg(0, 8'h44), count);
      core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd11, 1'b0);
      wait_injection(1, 20000);
      wait_change(pair_reg(0, 8'h44), count, 20000, count);
      wait_mode(0, `CPO_MODE_LOCK, 100000);
      $sformat(text, "the divergence in cycle %0d rolled back, %0d pops now", core_inj_cycle(1),
               pair_slot[0].mem.device_pops);
      note(text);
      run_cycles(3000);
    end
    reg_read(pair_reg(0, 8'h44), count);
    if (count < 2) tb_error("fewer rollbacks than divergences");
    expect_no_fault(0);
    halt_all();
    wait_quiet(60000);
    exit_lock(0);
    wait_quiet(60000);
    wait_fabric_idle(200000);
    log_check_pops(0);
    pair_slot[0].mem.dev_latency = 0;
  end
endtask

// A device write followed by a device read, in lock and across an exit
task automatic test_doorbell_status;
  integer iteration;
  integer writes;
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    core_program(0, 10'd110, 10'd40, 10'd60, 10'd20, 10'd40, 10'd40);
    core_program(1, 10'd110, 10'd40, 10'd60, 10'd20, 10'd40, 10'd40);
    run_cycles(4000);
    enter_lock(0, 3, 64, 1024);
    run_cycles(8000);
    $sformat(text, "pairs so far: %0d in split, %0d in lock, %0d held", log_pairs_split, log_pairs_lock,
             log_pairs_held);
    note(text);
    for (iteration = 0; iteration < 8 && log_pairs_across_held == 0;
         iteration = iteration + 1) begin
      pair_slot[0].mem.ready_permille = 10'd200;
      pair_slot[0].mem.latency_min = 20;
      pair_slot[0].mem.latency_max = 60;
      writes = log_dev_aw_core[0];
      start = cycle;
      while (log_dev_aw_core[0] == writes) begin
        @(posedge clk);
        if (cycle - start > 40000) fail("the primary issued no device write in lock");
      end
      note("a doorbell was taken in lock, requesting the exit");
      log_trace = 1'b1;
      exit_lock(0);
      run_cycles(3000);
      log_trace = 1'b0;
      pair_slot[0].mem.ready_permille = 10'd750;
      pair_slot[0].mem.latency_min = 2;
      pair_slot[0].mem.latency_max = 24;
      $sformat(text, "pairs so far: %0d in split, %0d in lock, %0d across an exit (%0d held), %0d held in all",
               log_pairs_split, log_pairs_lock, log_pairs_across, log_pairs_across_held, log_pairs_held);
      note(text);
      if (log_pairs_across_held == 0) enter_lock(0, 3, 64, 1024);
    end
    $sformat(text, "%0d device reads at the fabric, %0d order violations", log_fab_dev_reads, log_order_errors);
    note(text);
    if (log_order_errors != 0) tb_error("a device read reached the device before an older device write");
    if (log_pairs_lock == 0) tb_error("no doorbell and status pair ran in lock");
    if (log_pairs_split == 0) tb_error("no doorbell and status pair ran in split mode");
    if (log_pairs_across == 0) tb_error("no doorbell and status pair ran across an exit");
    if (log_pairs_across_held == 0) tb_error("no status read after an exit met a doorbell still in the gate");
    expect_no_fault(0);
  end
endtask

// A mismatch in the state readback at entry, once and then on every retry
task automatic test_entry_verify_mismatch;
  integer writes;
  integer reads;
  reg [63:0] released;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, 8'h14), 32'd2);
    reg_write(pair_reg(0, 8'h08), 32'd3);
    reg_write(pair_reg(0, 8'h18), 32'd64);
    ref_image_words(0, 64);
    note("a single flipped readback word of the checker, recovered by a recopy");
    writes = log_st_writes1;
    reads = log_st_reads1;
    core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd37, 6'd3, 1'b0);
    request_mode(0, `CPO_MODE_LOCK);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    in_lock[0] = 1'b1;
    $sformat(text, "entry copied %0d words and read back %0d words of the checker", log_st_writes1 - writes,
             log_st_reads1 - reads);
    note(text);
    if (core_inj_count(1) != 1) tb_error("the readback was not corrupted once");
    if (log_st_writes1 - writes != 128 || log_st_reads1 - reads < 102 || log_st_reads1 - reads > 128)
      tb_error("the entry did not copy and verify twice");
    reg_expect(pair_reg(0, 8'h48), 32'd1, 32'hFFFF_FFFF);
    expect_no_fault(0);
    run_cycles(2000);
    exit_lock(0);

    note("the same word flipped in every readback, past the retry limit of 2");
    writes = log_st_writes1;
    reads = log_st_reads1;
    released = checker_release_cycle[0];
    core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd37, 6'd3, 1'b1);
    request_mode(0, `CPO_MODE_LOCK);
    wait_fault(100000);
    $sformat(text, "entry copied %0d words and read back %0d words of the checker before the fault",
             log_st_writes1 - writes, log_st_reads1 - reads);
    note(text);
    if (log_st_writes1 - writes != 192 || log_st_reads1 - reads < 114 || log_st_reads1 - reads > 192)
      tb_error("the entry did not copy and verify 1 + RETRY_LIMIT times");
    if (checker_release_cycle[0] != released) tb_error("the checker was released by a failed entry");
    log_expect_fault(0, `CPO_CAUSE_ENTRY_VERIFY, 32'd37, 32'h0000_03FF, 1);
    reg_expect(pair_reg(0, 8'h48), 32'd1, 32'hFFFF_FFFF);
    core_disarm(1);
    log_clear_restart(0, `TB_CODE_BASE, `TB_CODE_BASE + `TB_CODE_STRIDE);
    run_cycles(2000);
  end
endtask

// A mismatch found by a checkpoint's state compare
task automatic test_ckpt_compare_mismatch;
  reg [31:0] data;
  reg [31:0] commits;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    enter_lock(0, 4, 128, 1024);
    run_cycles(3000);
    reg_read(pair_reg(0, 8'h40), commits);
    note("flipping the checker's word 77 in the next checkpoint compare");
    core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd77, 6'd9, 1'b0);
    wait_injection(1, 40000);
    wait_change(pair_reg(0, 8'h44), 32'd0, 20000, data);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    $sformat(text, "compare read corrupted in cycle %0d, rollback flush rose in cycle %0d, released in cycle %0d",
             core_inj_cycle(1), flush_rise_cycle[0], release_cycle[0]);
    note(text);
    if (flush_rise_cycle[0] < core_inj_cycle(1)) tb_error("no rollback flush followed the compare mismatch");
    run_cycles(6000);
    reg_expect(pair_reg(0, 8'h44), 32'd1, 32'hFFFF_FFFF);
    reg_read(pair_reg(0, 8'h40), data);
    if (data <= commits + 1) tb_error("no checkpoint committed after the rollback");
    expect_no_fault(0);
  end
endtask

// Interrupt levels placed around the release of an entry, a checkpoint and a rollback
task automatic test_irq_release_cycle;
  integer kind;
  integer step;
  integer skew;
  integer words;
  integer gap;
  integer offset;
  integer exact;
  reg [63:0] mark;
  reg [63:0] raised;
  reg [63:0] release_at;
  reg [63:0] expected;
  reg [63:0] start;
  reg [31:0] count;
  reg [3:0] primary_level;
  reg [3:0] checker_level;
  reg found;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    skew = 5;
    words = 64;
    irq_watch = 1'b1;
    reg_write(pair_reg(0, 8'h14), 32'd7);
    for (kind = 0; kind < 3; kind = kind + 1) begin
      exact = 0;
      gap = 0;
      if (kind == 1) begin
        enter_lock(0, skew, words, 256);
      end
      for (step = 0; step < 6; step = step + 1) begin
        irq_seen_cycle[0] = 64'hFFFF_FFFF_FFFF_FFFF;
        irq_seen_cycle[1] = 64'hFFFF_FFFF_FFFF_FFFF;
        start = cycle;
        if (kind == 0) begin
          reg_write(pair_reg(0, 8'h08), skew);
          reg_write(pair_reg(0, 8'h18), words);
          reg_write(pair_reg(0, 8'h0C), 32'd256);
          ref_image_words(0, words);
          request_mode(0, `CPO_MODE_LOCK);
        end else if (kind == 2) begin
          reg_read(pair_reg(0, 8'h44), count);
          core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd13, 1'b0);
          while (!core_flush_req[0]) begin
            @(posedge clk);
            if (cycle - start > 20000) fail("no rollback started");
          end
        end

        // Find the checker's last verify word, the primary's last compare word or a late restore word
        found = 1'b0;
        while (!found) begin
          @(posedge clk);
          if (kind == 0 && core_st_valid[1] && core_st_ready[1] && !core_st_write[1] &&
              core_st_addr[19:10] == words - 1)
            found = 1'b1;
          if (kind == 1 && core_st_valid[0] && core_st_ready[0] && !core_st_write[0] &&
              core_st_addr[9:0] == words - 1)
            found = 1'b1;
          if (kind == 2 && core_st_valid[0] && core_st_ready[0] && core_st_write[0] &&
              core_st_addr[9:0] == words - 8)
            found = 1'b1;
          if (cycle - start > 100000) fail("the state transfer before the release was not seen");
        end
        mark = cycle;
        offset = (step == 0) ? 0 : gap - 3 + (step - 3);
        if (offset > 0) repeat (offset) @(posedge clk);
        irq_i[0] <= 1'b1;
        raised = cycle + 64'd1;
        while (release_cycle[0] <= mark) begin
          @(posedge clk);
          if (cycle - start > 100000) fail("no release followed");
        end
        repeat (skew + 8) @(posedge clk);
        if (kind == 0) in_lock[0] = 1'b1;
        release_at = release_cycle[0];
        if (step == 0) gap = release_at - mark;
        expected = (raised + 64'd2 > release_at) ? raised + 64'd2 : release_at;
        if (raised + 64'd2 == release_at) exact = exact + 1;
        $sformat(text, "%0s: level raised in cycle %0d, release %0d, primary saw it in %0d, checker in %0d",
                 (kind == 0) ? "entry" : (kind == 1) ? "checkpoint" : "rollback", raised, release_at,
                 irq_seen_cycle[0], irq_seen_cycle[1]);
        note(text);
        if (irq_seen_cycle[0] != expected) tb_error("the primary did not get the level in the expected cycle");
        if (irq_seen_cycle[1] != expected + skew)
          tb_error("the checker did not get the level skew cycles after the primary");
        primary_level = core_first_irq(0);
        checker_level = core_first_irq(1);
        if (raised + 64'd2 <= release_at &&
            (!primary_level[0] || !checker_level[0] || core_first_run(0) != release_at ||
             core_first_run(1) != release_at + skew))
          tb_error("a core did not see the level in its own first running cycle");
        run_cycles(600);
        @(posedge clk);
        irq_i[0] <= 1'b0;
        run_cycles(400);
        if (kind == 0) exit_lock(0);
      end
      $sformat(text, "%0d of 6 levels reached the synchronizer output in the release cycle", exact);
      note(text);
      if (exact == 0) tb_error("no level reached the synchronizer output in the release cycle");
    end
    expect_no_fault(0);
  end
endtask

// Interrupt levels toggling through entry verifies and checkpoint compares at skew 16
task automatic test_irq_toggle_skew16;
  integer round;
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, 8'h14), 32'd0);
    log_irq_rng = mix64(seed + 64'd99);
    log_irq_toggle = 1'b1;
    for (round = 0; round < 3; round = round + 1) begin
      enter_lock(0, 16, 64, 256);
      run_cycles(6000);
      exit_lock(0);
      run_cycles(500);
    end
    log_irq_toggle = 1'b0;
    @(posedge clk);
    irq_i <= '0;
    $sformat(text, "%0d toggles during entry verifies, %0d during checkpoint compares", log_toggles_verify,
             log_toggles_compare);
    note(text);
    if (log_toggles_verify == 0 || log_toggles_compare == 0)
      tb_error("the levels did not toggle during both kinds of state read");
    reg_read(pair_reg(0, 8'h40), data);
    $sformat(text, "%0d checkpoints committed", data);
    note(text);
    if (data < 6) tb_error("too few checkpoints to cover the compares");
    reg_expect(pair_reg(0, 8'h44), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h70), 32'd0, 32'hFFFF_FFFF);
    expect_counters(0, 3, 3, 0);
    expect_no_fault(0);
  end
endtask

// Self-test injections counted on idle cycles
task automatic test_selftest_count;
  reg [31:0] first;
  reg [31:0] second;
  reg [63:0] first_cycle;
  integer idle_all;
  integer idle_any;
  integer elapsed;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, 8'h30), 32'd20);
    note("split mode makes no injection");
    run_cycles(2000);
    reg_expect(pair_reg(0, 8'h58), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, 8'h58), 32'd0, 32'hFFFF_FFFF);

    enter_lock(0, 6, 64, 65536);
    note("lock with traffic: at most one injection a cycle, one on every running cycle with all lanes idle");
    reg_read(pair_reg(0, 8'h58), first);
    first_cycle = apb_cycle;
    idle_all = log_idle_all;
    idle_any = log_idle_any;
    run_cycles(3000);
    reg_read(pair_reg(0, 8'h58), second);
    elapsed = apb_cycle - first_cycle;
    $sformat(text, "%0d injections in %0d cycles, %0d cycles with a lane idle, %0d with all idle while running",
             second - first, elapsed, log_idle_any - idle_any, log_idle_all - idle_all);
    note(text);
    if (second - first > elapsed) tb_error("more than one injection a cycle");
    if (second - first + 12 < log_idle_all - idle_all) tb_error("idle cycles went without an injection");
    if (second - first > log_idle_any - idle_any + 12) tb_error("injections on cycles with no idle lane");
    reg_expect(pair_reg(0, 8'h44), 32'd0, 32'hFFFF_FFFF);

    note("lock with the programs halted: every cycle is idle");
    halt_all();
    wait_quiet(60000);
    repeat (50) @(posedge clk);
    reg_read(pair_reg(0, 8'h58), first);
    first_cycle = apb_cycle;
    run_cycles(1000);
    reg_read(pair_reg(0, 8'h58), second);
    elapsed = apb_cycle - first_cycle;
    $sformat(text, "%0d injections in %0d idle cycles", second - first, elapsed);
    note(text);
    if (second - first != elapsed) tb_error("not every idle cycle in lock made a self-test injection");
    reg_expect(pair_reg(1, 8'h58), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h44), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);

    // Resume in split mode, because the models restart both cores of a locked pair in one cycle
    exit_lock(0);
    resume_all();
    run_cycles(2000);
  end
endtask

// Real mismatches on ready bits and acks during self-test cycles
task automatic test_selftest_real_mismatch;
  integer kind_index;
  integer tries;
  integer eligible;
  integer skew;
  reg [4:0] kind;
  integer lane;
  reg [31:0] old_time;
  reg [31:0] flag_time;
  reg [31:0] lanes;
  reg [63:0] diverged;
  reg [3:0] idle;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, 8'h14), 32'd7);
    for (kind_index = 0; kind_index < 3; kind_index = kind_index + 1) begin
      kind = (kind_index == 0) ? `TB_INJ_BREADY : (kind_index == 1) ? `TB_INJ_RREADY : `TB_INJ_DRAIN_ACK;
      lane = (kind_index == 0) ? `CPO_LANE_BREADY : (kind_index == 1) ? `CPO_LANE_RREADY :
          `CPO_LANE_DRAIN_ACK;
      skew = 3 + kind_index * 6;
      enter_lock(0, skew, 64, 512);
      eligible = 0;
      for (tries = 0; tries < 6 && eligible == 0; tries = tries + 1) begin
        run_cycles(500);
        reg_read(pair_reg(0, 8'h70), old_time);
        core_inject(1, kind, cycle + 64'd10, 10'd0, 6'd0, 1'b0);
        wait_injection(1, 40000);
        diverged = core_inj_cycle(1);
        idle = log_idle_hist[(diverged - skew) % 256];
        wait_change(pair_reg(0, 8'h70), old_time, 4000, flag_time);
        reg_read(pair_reg(0, 8'h74), lanes);
        $sformat(text, "lane %0d: checker diverged in cycle %0d, primary lanes idle %b, flagged in cycle %0d, lanes 0x%03h",
                 lane, diverged, idle, flag_time, lanes);
        note(text);
        if (idle != 4'd0) eligible = eligible + 1;
        if (flag_time > diverged[31:0] + 32'd3) tb_error("a mismatch was not flagged within skew + 3 cycles");
        if (!lanes[lane]) tb_error("MISMATCH_LANE does not name the diverged lane");
        if (lanes[11]) tb_error("MISMATCH_LANE reads 1 in the self-test lane");
        core_disarm(1);
        wait_mode(0, `CPO_MODE_LOCK, 100000);
      end
      if (eligible == 0) tb_error("no divergence fell on a self-test cycle");
      exit_lock(0);
    end
    expect_no_fault(0);
  end
endtask

// Header name of table entry n, from the Registers and Faults sections
function automatic [8*40-1:0] log_hdr_name(input integer entry);
  case (entry)
    0: log_hdr_name = "CPO_ID_VALUE";
    1: log_hdr_name = "CPO_VERSION_VALUE";
    2: log_hdr_name = "CPO_APB_SPAN";
    3: log_hdr_name = "CPO_PAIRS";
    4: log_hdr_name = "CPO_REG_ID";
    5: log_hdr_name = "CPO_REG_VERSION";
    6: log_hdr_name = "CPO_REG_CYCLE";
    7: log_hdr_name = "CPO_REG_FAULT_SUMMARY";
    8: log_hdr_name = "CPO_PAIR_BASE";
    9: log_hdr_name = "CPO_PAIR_STRIDE";
    10: log_hdr_name = "CPO_REG_MODE_REQ";
    11: log_hdr_name = "CPO_REG_STATUS";
    12: log_hdr_name = "CPO_REG_SKEW";
    13: log_hdr_name = "CPO_REG_INTERVAL";
    14: log_hdr_name = "CPO_REG_WATERMARK";
    15: log_hdr_name = "CPO_REG_RETRY_LIMIT";
    16: log_hdr_name = "CPO_REG_IMAGE_WORDS";
    17: log_hdr_name = "CPO_REG_TIMEOUT";
    18: log_hdr_name = "CPO_REG_BOOT_LO";
    19: log_hdr_name = "CPO_REG_BOOT_HI";
    20: log_hdr_name = "CPO_REG_PBOOT_LO";
    21: log_hdr_name = "CPO_REG_PBOOT_HI";
    22: log_hdr_name = "CPO_REG_IDLE";
    23: log_hdr_name = "CPO_REG_CNT_CKPT";
    24: log_hdr_name = "CPO_REG_CNT_ROLLBACK";
    25: log_hdr_name = "CPO_REG_CNT_ENTRY";
    26: log_hdr_name = "CPO_REG_CNT_EXIT";
    27: log_hdr_name = "CPO_REG_CNT_REFUSED";
    28: log_hdr_name = "CPO_REG_CNT_PROTERR";
    29: log_hdr_name = "CPO_REG_CNT_SELFTEST";
    30: log_hdr_name = "CPO_REG_FAULT_CAUSE";
    31: log_hdr_name = "CPO_REG_FAULT_DETAIL";
    32: log_hdr_name = "CPO_REG_FAULT_COUNT";
    33: log_hdr_name = "CPO_REG_FAULT_CLEAR";
    34: log_hdr_name = "CPO_REG_MISMATCH_TIME";
    35: log_hdr_name = "CPO_REG_MISMATCH_LANE";
    36: log_hdr_name = "CPO_FAULT_SUMMARY_PAIR0_SHIFT";
    37: log_hdr_name = "CPO_FAULT_SUMMARY_PAIR0_MASK";
    38: log_hdr_name = "CPO_FAULT_SUMMARY_PAIR1_SHIFT";
    39: log_hdr_name = "CPO_FAULT_SUMMARY_PAIR1_MASK";
    40: log_hdr_name = "CPO_FAULT_SUMMARY_RAILS_SHIFT";
    41: log_hdr_name = "CPO_FAULT_SUMMARY_RAILS_MASK";
    42: log_hdr_name = "CPO_FAULT_RAILS_OK";
    43: log_hdr_name = "CPO_FAULT_RAILS_FATAL";
    44: log_hdr_name = "CPO_MODE_REQ_MODE_SHIFT";
    45: log_hdr_name = "CPO_MODE_REQ_MODE_MASK";
    46: log_hdr_name = "CPO_STATUS_MODE_SHIFT";
    47: log_hdr_name = "CPO_STATUS_MODE_MASK";
    48: log_hdr_name = "CPO_STATUS_PHASE_SHIFT";
    49: log_hdr_name = "CPO_STATUS_PHASE_MASK";
    50: log_hdr_name = "CPO_STATUS_QUEUED_SHIFT";
    51: log_hdr_name = "CPO_STATUS_QUEUED_MASK";
    52: log_hdr_name = "CPO_STATUS_QUEUED_MODE_SHIFT";
    53: log_hdr_name = "CPO_STATUS_QUEUED_MODE_MASK";
    54: log_hdr_name = "CPO_STATUS_FAULT_SHIFT";
    55: log_hdr_name = "CPO_STATUS_FAULT_MASK";
    56: log_hdr_name = "CPO_SKEW_SHIFT";
    57: log_hdr_name = "CPO_SKEW_MASK";
    58: log_hdr_name = "CPO_INTERVAL_SHIFT";
    59: log_hdr_name = "CPO_INTERVAL_MASK";
    60: log_hdr_name = "CPO_WATERMARK_SHIFT";
    61: log_hdr_name = "CPO_WATERMARK_MASK";
    62: log_hdr_name = "CPO_RETRY_LIMIT_SHIFT";
    63: log_hdr_name = "CPO_RETRY_LIMIT_MASK";
    64: log_hdr_name = "CPO_IMAGE_WORDS_SHIFT";
    65: log_hdr_name = "CPO_IMAGE_WORDS_MASK";
    66: log_hdr_name = "CPO_TIMEOUT_DRAIN_SHIFT";
    67: log_hdr_name = "CPO_TIMEOUT_DRAIN_MASK";
    68: log_hdr_name = "CPO_TIMEOUT_FLUSH_SHIFT";
    69: log_hdr_name = "CPO_TIMEOUT_FLUSH_MASK";
    70: log_hdr_name = "CPO_TIMEOUT_STATE_SHIFT";
    71: log_hdr_name = "CPO_TIMEOUT_STATE_MASK";
    72: log_hdr_name = "CPO_TIMEOUT_GATE_SHIFT";
    73: log_hdr_name = "CPO_TIMEOUT_GATE_MASK";
    74: log_hdr_name = "CPO_IDLE_SHIFT";
    75: log_hdr_name = "CPO_IDLE_MASK";
    76: log_hdr_name = "CPO_SKEW_MIN";
    77: log_hdr_name = "CPO_SKEW_MAX";
    78: log_hdr_name = "CPO_INTERVAL_MIN";
    79: log_hdr_name = "CPO_INTERVAL_MAX";
    80: log_hdr_name = "CPO_WATERMARK_MIN";
    81: log_hdr_name = "CPO_WATERMARK_MAX";
    82: log_hdr_name = "CPO_RETRY_LIMIT_MIN";
    83: log_hdr_name = "CPO_RETRY_LIMIT_MAX";
    84: log_hdr_name = "CPO_IMAGE_WORDS_MIN";
    85: log_hdr_name = "CPO_IMAGE_WORDS_MAX";
    86: log_hdr_name = "CPO_TIMEOUT_LOG_MIN";
    87: log_hdr_name = "CPO_TIMEOUT_LOG_MAX";
    88: log_hdr_name = "CPO_IDLE_LOG_MIN";
    89: log_hdr_name = "CPO_IDLE_LOG_MAX";
    90: log_hdr_name = "CPO_MODE_REQ_RESET";
    91: log_hdr_name = "CPO_SKEW_RESET";
    92: log_hdr_name = "CPO_INTERVAL_RESET";
    93: log_hdr_name = "CPO_WATERMARK_RESET";
    94: log_hdr_name = "CPO_RETRY_LIMIT_RESET";
    95: log_hdr_name = "CPO_IMAGE_WORDS_RESET";
    96: log_hdr_name = "CPO_TIMEOUT_RESET";
    97: log_hdr_name = "CPO_IDLE_RESET";
    98: log_hdr_name = "CPO_FAULT_CAUSE_CAUSE_SHIFT";
    99: log_hdr_name = "CPO_FAULT_CAUSE_CAUSE_MASK";
    100: log_hdr_name = "CPO_FAULT_CAUSE_VALID_SHIFT";
    101: log_hdr_name = "CPO_FAULT_CAUSE_VALID_MASK";
    102: log_hdr_name = "CPO_FAULT_CLEAR_GO_SHIFT";
    103: log_hdr_name = "CPO_FAULT_CLEAR_GO_MASK";
    104: log_hdr_name = "CPO_MISMATCH_LANE_SHIFT";
    105: log_hdr_name = "CPO_MISMATCH_LANE_MASK";
    106: log_hdr_name = "CPO_MODE_SPLIT";
    107: log_hdr_name = "CPO_MODE_LOCK";
    108: log_hdr_name = "CPO_MODE_FAULT";
    109: log_hdr_name = "CPO_PH_SPLIT";
    110: log_hdr_name = "CPO_PH_EN_DRAIN";
    111: log_hdr_name = "CPO_PH_EN_FLUSH";
    112: log_hdr_name = "CPO_PH_EN_COPY";
    113: log_hdr_name = "CPO_PH_EN_VERIFY";
    114: log_hdr_name = "CPO_PH_EN_RELEASE";
    115: log_hdr_name = "CPO_PH_LOCK";
    116: log_hdr_name = "CPO_PH_CK_DRAIN";
    117: log_hdr_name = "CPO_PH_CK_COMPARE";
    118: log_hdr_name = "CPO_PH_CK_RELEASE";
    119: log_hdr_name = "CPO_PH_RB_FLUSH";
    120: log_hdr_name = "CPO_PH_RB_RESTORE";
    121: log_hdr_name = "CPO_PH_RB_RELEASE";
    122: log_hdr_name = "CPO_PH_EX_FLUSH";
    123: log_hdr_name = "CPO_PH_EX_WRITE";
    124: log_hdr_name = "CPO_PH_EX_RELEASE";
    125: log_hdr_name = "CPO_PH_FAULT";
    126: log_hdr_name = "CPO_PH_FC_DRAIN";
    127: log_hdr_name = "CPO_PH_FC_FLUSH";
    128: log_hdr_name = "CPO_PH_FC_WRITE";
    129: log_hdr_name = "CPO_PH_FC_RELEASE";
    130: log_hdr_name = "CPO_CAUSE_NONE";
    131: log_hdr_name = "CPO_CAUSE_TMO_DRAIN";
    132: log_hdr_name = "CPO_CAUSE_TMO_FLUSH";
    133: log_hdr_name = "CPO_CAUSE_TMO_STATE";
    134: log_hdr_name = "CPO_CAUSE_TMO_GATE";
    135: log_hdr_name = "CPO_CAUSE_ENTRY_VERIFY";
    136: log_hdr_name = "CPO_CAUSE_RETRY_LIMIT";
    137: log_hdr_name = "CPO_CAUSE_SELFTEST";
    138: log_hdr_name = "CPO_CAUSE_REPLAY_DIVERGE";
    139: log_hdr_name = "CPO_CAUSE_REPLAY_UNUSED";
    140: log_hdr_name = "CPO_CAUSE_WRITE_ERROR";
    141: log_hdr_name = "CPO_CAUSE_MISMATCH";
    142: log_hdr_name = "CPO_LANE_AW";
    143: log_hdr_name = "CPO_LANE_W_DATA";
    144: log_hdr_name = "CPO_LANE_AR";
    145: log_hdr_name = "CPO_LANE_AWVALID";
    146: log_hdr_name = "CPO_LANE_WVALID";
    147: log_hdr_name = "CPO_LANE_ARVALID";
    148: log_hdr_name = "CPO_LANE_BREADY";
    149: log_hdr_name = "CPO_LANE_RREADY";
    150: log_hdr_name = "CPO_LANE_DRAIN_ACK";
    151: log_hdr_name = "CPO_LANE_FLUSH_ACK";
    152: log_hdr_name = "CPO_LANE_RETIRE";
    153: log_hdr_name = "CPO_LANE_SELFTEST";
    154: log_hdr_name = "CPO_REG_CNT_OFFLINE_DENY";
    155: log_hdr_name = "CPO_STATUS_OFFLINE_EVEN_SHIFT";
    156: log_hdr_name = "CPO_STATUS_OFFLINE_EVEN_MASK";
    157: log_hdr_name = "CPO_STATUS_OFFLINE_ODD_SHIFT";
    default: log_hdr_name = "CPO_STATUS_OFFLINE_ODD_MASK";
  endcase
endfunction

function automatic [31:0] log_hdr_value(input integer entry);
  case (entry)
    0: log_hdr_value = 32'h43504F01;
    1: log_hdr_value = 32'h00010000;
    2: log_hdr_value = 32'h00001000;
    3: log_hdr_value = 32'h00000002;
    4: log_hdr_value = 32'h00000000;
    5: log_hdr_value = 32'h00000004;
    6: log_hdr_value = 32'h00000008;
    7: log_hdr_value = 32'h0000000C;
    8: log_hdr_value = 32'h00000100;
    9: log_hdr_value = 32'h00000100;
    10: log_hdr_value = 32'h00000000;
    11: log_hdr_value = 32'h00000004;
    12: log_hdr_value = 32'h00000008;
    13: log_hdr_value = 32'h0000000C;
    14: log_hdr_value = 32'h00000010;
    15: log_hdr_value = 32'h00000014;
    16: log_hdr_value = 32'h00000018;
    17: log_hdr_value = 32'h0000001C;
    18: log_hdr_value = 32'h00000020;
    19: log_hdr_value = 32'h00000024;
    20: log_hdr_value = 32'h00000028;
    21: log_hdr_value = 32'h0000002C;
    22: log_hdr_value = 32'h00000030;
    23: log_hdr_value = 32'h00000040;
    24: log_hdr_value = 32'h00000044;
    25: log_hdr_value = 32'h00000048;
    26: log_hdr_value = 32'h0000004C;
    27: log_hdr_value = 32'h00000050;
    28: log_hdr_value = 32'h00000054;
    29: log_hdr_value = 32'h00000058;
    30: log_hdr_value = 32'h00000060;
    31: log_hdr_value = 32'h00000064;
    32: log_hdr_value = 32'h00000068;
    33: log_hdr_value = 32'h0000006C;
    34: log_hdr_value = 32'h00000070;
    35: log_hdr_value = 32'h00000074;
    36: log_hdr_value = 32'h00000000;
    37: log_hdr_value = 32'h00000001;
    38: log_hdr_value = 32'h00000001;
    39: log_hdr_value = 32'h00000002;
    40: log_hdr_value = 32'h00000002;
    41: log_hdr_value = 32'h0000000C;
    42: log_hdr_value = 32'h00000001;
    43: log_hdr_value = 32'h00000002;
    44: log_hdr_value = 32'h00000000;
    45: log_hdr_value = 32'h00000003;
    46: log_hdr_value = 32'h00000000;
    47: log_hdr_value = 32'h00000003;
    48: log_hdr_value = 32'h00000004;
    49: log_hdr_value = 32'h000001F0;
    50: log_hdr_value = 32'h0000000C;
    51: log_hdr_value = 32'h00001000;
    52: log_hdr_value = 32'h00000010;
    53: log_hdr_value = 32'h00030000;
    54: log_hdr_value = 32'h00000014;
    55: log_hdr_value = 32'h00100000;
    56: log_hdr_value = 32'h00000000;
    57: log_hdr_value = 32'h0000001F;
    58: log_hdr_value = 32'h00000000;
    59: log_hdr_value = 32'h0001FFFF;
    60: log_hdr_value = 32'h00000000;
    61: log_hdr_value = 32'h0000007F;
    62: log_hdr_value = 32'h00000000;
    63: log_hdr_value = 32'h00000007;
    64: log_hdr_value = 32'h00000000;
    65: log_hdr_value = 32'h000003FF;
    66: log_hdr_value = 32'h00000000;
    67: log_hdr_value = 32'h0000001F;
    68: log_hdr_value = 32'h00000008;
    69: log_hdr_value = 32'h00001F00;
    70: log_hdr_value = 32'h00000010;
    71: log_hdr_value = 32'h001F0000;
    72: log_hdr_value = 32'h00000018;
    73: log_hdr_value = 32'h1F000000;
    74: log_hdr_value = 32'h00000000;
    75: log_hdr_value = 32'h0000001F;
    76: log_hdr_value = 32'h00000001;
    77: log_hdr_value = 32'h00000010;
    78: log_hdr_value = 32'h00000100;
    79: log_hdr_value = 32'h00010000;
    80: log_hdr_value = 32'h00000019;
    81: log_hdr_value = 32'h00000064;
    82: log_hdr_value = 32'h00000000;
    83: log_hdr_value = 32'h00000007;
    84: log_hdr_value = 32'h00000040;
    85: log_hdr_value = 32'h00000200;
    86: log_hdr_value = 32'h00000008;
    87: log_hdr_value = 32'h00000014;
    88: log_hdr_value = 32'h00000008;
    89: log_hdr_value = 32'h00000014;
    90: log_hdr_value = 32'h00000000;
    91: log_hdr_value = 32'h00000002;
    92: log_hdr_value = 32'h00001000;
    93: log_hdr_value = 32'h0000004B;
    94: log_hdr_value = 32'h00000003;
    95: log_hdr_value = 32'h00000200;
    96: log_hdr_value = 32'h10101010;
    97: log_hdr_value = 32'h0000000C;
    98: log_hdr_value = 32'h00000000;
    99: log_hdr_value = 32'h0000000F;
    100: log_hdr_value = 32'h0000001F;
    101: log_hdr_value = 32'h80000000;
    102: log_hdr_value = 32'h00000000;
    103: log_hdr_value = 32'h00000001;
    104: log_hdr_value = 32'h00000000;
    105: log_hdr_value = 32'h00000FFF;
    106: log_hdr_value = 32'h00000000;
    107: log_hdr_value = 32'h00000001;
    108: log_hdr_value = 32'h00000002;
    109: log_hdr_value = 32'h00000000;
    110: log_hdr_value = 32'h00000001;
    111: log_hdr_value = 32'h00000002;
    112: log_hdr_value = 32'h00000003;
    113: log_hdr_value = 32'h00000004;
    114: log_hdr_value = 32'h00000005;
    115: log_hdr_value = 32'h00000006;
    116: log_hdr_value = 32'h00000007;
    117: log_hdr_value = 32'h00000008;
    118: log_hdr_value = 32'h00000009;
    119: log_hdr_value = 32'h0000000A;
    120: log_hdr_value = 32'h0000000B;
    121: log_hdr_value = 32'h0000000C;
    122: log_hdr_value = 32'h0000000D;
    123: log_hdr_value = 32'h0000000E;
    124: log_hdr_value = 32'h0000000F;
    125: log_hdr_value = 32'h00000010;
    126: log_hdr_value = 32'h00000011;
    127: log_hdr_value = 32'h00000012;
    128: log_hdr_value = 32'h00000013;
    129: log_hdr_value = 32'h00000014;
    130: log_hdr_value = 32'h00000000;
    131: log_hdr_value = 32'h00000001;
    132: log_hdr_value = 32'h00000002;
    133: log_hdr_value = 32'h00000003;
    134: log_hdr_value = 32'h00000004;
    135: log_hdr_value = 32'h00000005;
    136: log_hdr_value = 32'h00000006;
    137: log_hdr_value = 32'h00000007;
    138: log_hdr_value = 32'h00000008;
    139: log_hdr_value = 32'h00000009;
    140: log_hdr_value = 32'h0000000A;
    141: log_hdr_value = 32'h0000000B;
    142: log_hdr_value = 32'h00000000;
    143: log_hdr_value = 32'h00000001;
    144: log_hdr_value = 32'h00000002;
    145: log_hdr_value = 32'h00000003;
    146: log_hdr_value = 32'h00000004;
    147: log_hdr_value = 32'h00000005;
    148: log_hdr_value = 32'h00000006;
    149: log_hdr_value = 32'h00000007;
    150: log_hdr_value = 32'h00000008;
    151: log_hdr_value = 32'h00000009;
    152: log_hdr_value = 32'h0000000A;
    153: log_hdr_value = 32'h0000000B;
    154: log_hdr_value = 32'h0000005C;
    155: log_hdr_value = 32'h00000018;
    156: log_hdr_value = 32'h01000000;
    157: log_hdr_value = 32'h00000019;
    default: log_hdr_value = 32'h02000000;
  endcase
endfunction


// Pair register by number: {offset, reset value, access}, access 0 RO, 1 RW, 2 WO
function automatic [41:0] log_pair_register(input integer entry);
  case (entry)
    0: log_pair_register = {8'h00, 32'd0, 2'd1};
    1: log_pair_register = {8'h04, 32'd0, 2'd0};
    2: log_pair_register = {8'h08, 32'd2, 2'd1};
    3: log_pair_register = {8'h0C, 32'd4096, 2'd1};
    4: log_pair_register = {8'h10, 32'd75, 2'd1};
    5: log_pair_register = {8'h14, 32'd3, 2'd1};
    6: log_pair_register = {8'h18, 32'd512, 2'd1};
    7: log_pair_register = {8'h1C, 32'h1010_1010, 2'd1};
    8: log_pair_register = {8'h20, 32'd0, 2'd1};
    9: log_pair_register = {8'h24, 32'd0, 2'd1};
    10: log_pair_register = {8'h28, 32'd0, 2'd1};
    11: log_pair_register = {8'h2C, 32'd0, 2'd1};
    12: log_pair_register = {8'h30, 32'd12, 2'd1};
    13: log_pair_register = {8'h40, 32'd0, 2'd0};
    14: log_pair_register = {8'h44, 32'd0, 2'd0};
    15: log_pair_register = {8'h48, 32'd0, 2'd0};
    16: log_pair_register = {8'h4C, 32'd0, 2'd0};
    17: log_pair_register = {8'h50, 32'd0, 2'd0};
    18: log_pair_register = {8'h54, 32'd0, 2'd0};
    19: log_pair_register = {8'h58, 32'd0, 2'd0};
    20: log_pair_register = {8'h60, 32'd0, 2'd0};
    21: log_pair_register = {8'h64, 32'd0, 2'd0};
    22: log_pair_register = {8'h68, 32'd0, 2'd0};
    23: log_pair_register = {8'h6C, 32'd0, 2'd2};
    24: log_pair_register = {8'h70, 32'd0, 2'd0};
    25: log_pair_register = {8'h74, 32'd0, 2'd0};
    default: log_pair_register = {8'h5C, 32'd0, 2'd0};
  endcase
endfunction

// Setting write that must be refused: {offset, value}
function automatic [39:0] log_bad_setting(input integer entry);
  case (entry)
    0: log_bad_setting = {8'h08, 32'd0};
    1: log_bad_setting = {8'h08, 32'd17};
    2: log_bad_setting = {8'h08, 32'd31};
    3: log_bad_setting = {8'h08, 32'h0000_0024};
    4: log_bad_setting = {8'h08, 32'h8000_0002};
    5: log_bad_setting = {8'h0C, 32'd0};
    6: log_bad_setting = {8'h0C, 32'd255};
    7: log_bad_setting = {8'h0C, 32'd65537};
    8: log_bad_setting = {8'h0C, 32'h0001_FFFF};
    9: log_bad_setting = {8'h0C, 32'h0002_1000};
    10: log_bad_setting = {8'h0C, 32'h8000_1000};
    11: log_bad_setting = {8'h10, 32'd0};
    12: log_bad_setting = {8'h10, 32'd24};
    13: log_bad_setting = {8'h10, 32'd101};
    14: log_bad_setting = {8'h10, 32'd127};
    15: log_bad_setting = {8'h10, 32'h0000_00CB};
    16: log_bad_setting = {8'h10, 32'h0001_004B};
    17: log_bad_setting = {8'h14, 32'd8};
    18: log_bad_setting = {8'h14, 32'd15};
    19: log_bad_setting = {8'h14, 32'h8000_0003};
    20: log_bad_setting = {8'h18, 32'd0};
    21: log_bad_setting = {8'h18, 32'd63};
    22: log_bad_setting = {8'h18, 32'd513};
    23: log_bad_setting = {8'h18, 32'd1023};
    24: log_bad_setting = {8'h18, 32'h0000_0440};
    25: log_bad_setting = {8'h1C, 32'h1010_1007};
    26: log_bad_setting = {8'h1C, 32'h1010_0710};
    27: log_bad_setting = {8'h1C, 32'h1007_1010};
    28: log_bad_setting = {8'h1C, 32'h0710_1010};
    29: log_bad_setting = {8'h1C, 32'h1010_1015};
    30: log_bad_setting = {8'h1C, 32'h1010_1510};
    31: log_bad_setting = {8'h1C, 32'h1015_1010};
    32: log_bad_setting = {8'h1C, 32'h1510_1010};
    33: log_bad_setting = {8'h1C, 32'h1010_1030};
    34: log_bad_setting = {8'h1C, 32'h1010_9010};
    35: log_bad_setting = {8'h1C, 32'h1050_1010};
    36: log_bad_setting = {8'h1C, 32'h3010_1010};
    37: log_bad_setting = {8'h1C, 32'h0000_0000};
    38: log_bad_setting = {8'h30, 32'd0};
    39: log_bad_setting = {8'h30, 32'd7};
    40: log_bad_setting = {8'h30, 32'd21};
    41: log_bad_setting = {8'h30, 32'h0000_002C};
    42: log_bad_setting = {8'h00, 32'd2};
    43: log_bad_setting = {8'h00, 32'd3};
    44: log_bad_setting = {8'h00, 32'h0000_0004};
    45: log_bad_setting = {8'h00, 32'h0000_0101};
    46: log_bad_setting = {8'h00, 32'h8000_0001};
    47: log_bad_setting = {8'h6C, 32'd1};
    48: log_bad_setting = {8'h6C, 32'd0};
    default: log_bad_setting = {8'h6C, 32'd2};
  endcase
endfunction

// Legal setting that must read back: {offset, value}
function automatic [39:0] log_good_setting(input integer entry);
  case (entry)
    0: log_good_setting = {8'h08, 32'd1};
    1: log_good_setting = {8'h08, 32'd16};
    2: log_good_setting = {8'h0C, 32'd256};
    3: log_good_setting = {8'h0C, 32'd65536};
    4: log_good_setting = {8'h10, 32'd25};
    5: log_good_setting = {8'h10, 32'd100};
    6: log_good_setting = {8'h14, 32'd0};
    7: log_good_setting = {8'h14, 32'd7};
    8: log_good_setting = {8'h18, 32'd64};
    9: log_good_setting = {8'h18, 32'd512};
    10: log_good_setting = {8'h1C, 32'h0808_0808};
    11: log_good_setting = {8'h1C, 32'h1414_1414};
    12: log_good_setting = {8'h1C, 32'h0814_0A13};
    13: log_good_setting = {8'h30, 32'd8};
    14: log_good_setting = {8'h30, 32'd20};
    15: log_good_setting = {8'h20, 32'hFFFF_FFFF};
    16: log_good_setting = {8'h20, 32'h0000_0000};
    17: log_good_setting = {8'h24, 32'hFFFF_FFFF};
    18: log_good_setting = {8'h24, 32'h5A5A_A5A5};
    19: log_good_setting = {8'h28, 32'hFFFF_FFFF};
    20: log_good_setting = {8'h28, 32'h0000_0004};
    21: log_good_setting = {8'h2C, 32'hFFFF_FFFF};
    default: log_good_setting = {8'h2C, 32'h0000_0000};
  endcase
endfunction

function automatic log_pair_mapped(input [7:0] offset);
  log_pair_mapped = offset[1:0] == 2'd0 && (offset <= 8'h30 || (offset >= 8'h40 && offset <= 8'h74));
endfunction

// Every register: reset values, access, refusals, shadowing and boot addresses
task automatic test_regs_all;
  integer pair;
  integer entry;
  integer entries;
  integer offset;
  integer strobe_index;
  reg [41:0] register;
  reg [39:0] setting;
  reg [31:0] data;
  reg [31:0] before_value;
  reg [3:0] strobes;
  reg [63:0] boot;
  reg [63:0] start;
  integer reads;
  integer writes;
  reg [8*128-1:0] text;
  begin
    repeat (2) @(posedge clk);
    note("common block: identification, reset values and read-only access");
    reg_expect(12'h000, 32'h4350_4F01, 32'hFFFF_FFFF);
    reg_expect(12'h004, 32'h0001_0000, 32'hFFFF_FFFF);
    reg_read(12'h008, data);
    if (data != apb_cycle[31:0]) tb_error("CYCLE does not read the number of its access cycle");
    reg_expect(12'h00C, 32'h0000_0004, 32'hFFFF_FFFF);
    reg_refused(12'h000, 32'h0, 4'hF);
    reg_refused(12'h004, 32'h0, 4'hF);
    reg_refused(12'h008, 32'h0, 4'hF);
    reg_refused(12'h00C, 32'h1, 4'hF);

    note("reset values of every pair register");
    entries = 27;
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        register = log_pair_register(entry);
        reg_expect(pair_reg(pair, register[41:34]), register[33:2], 32'hFFFF_FFFF);
      end

    note("read-only pair registers refuse writes and keep their value");
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        register = log_pair_register(entry);
        if (register[1:0] == 2'd0) begin
          reg_refused(pair_reg(pair, register[41:34]), 32'h0000_0001, 4'hF);
          reg_refused(pair_reg(pair, register[41:34]), 32'hFFFF_FFFF, 4'hF);
        end
      end

    note("unmapped addresses: a read returns 0 with PSLVERR and a write changes nothing");
    for (offset = 16; offset < 256; offset = offset + 4) begin
      reg_unmapped(offset);
      reg_refused(offset, 32'h1234_5678, 4'hF);
    end
    for (pair = 0; pair < 2; pair = pair + 1)
      for (offset = 0; offset < 256; offset = offset + 4)
        if (!log_pair_mapped(offset)) begin
          reg_unmapped(pair_reg(pair, offset));
          reg_refused(pair_reg(pair, offset), 32'h0000_0001, 4'hF);
        end
    reg_unmapped(12'h300);
    reg_unmapped(12'h304);
    reg_unmapped(12'h774);
    reg_unmapped(12'hFFC);
    reg_refused(12'h308, 32'h0000_0001, 4'hF);
    note("addresses that are not word aligned are unmapped");
    reg_unmapped(12'h001);
    reg_unmapped(12'h10A);
    reg_refused(12'h109, 32'h0000_0005, 4'hF);

    note("writes with partial strobes are refused on every writable register");
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        register = log_pair_register(entry);
        if (register[1:0] != 2'd0)
          for (strobe_index = 0; strobe_index < 4; strobe_index = strobe_index + 1) begin
            strobes = (strobe_index == 0) ? 4'b0000 : (strobe_index == 1) ? 4'b0111 :
                (strobe_index == 2) ? 4'b1110 : 4'b0001;
            reg_refused(pair_reg(pair, register[41:34]),
                        (register[41:34] == 8'h00 || register[41:34] == 8'h6C) ? 32'd1 : register[33:2],
                        strobes);
          end
      end

    note("settings out of range, with stray bits, bad MODE_REQ and FAULT_CLEAR values");
    entries = 50;
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 0; entry < entries; entry = entry + 1) begin
        setting = log_bad_setting(entry);
        reg_refused(pair_reg(pair, setting[39:32]), setting[31:0], 4'hF);
      end
    reg_expect(pair_reg(0, 8'h50), 32'd0, 32'hFFFF_FFFF);

    note("legal settings read back, and a write to one pair leaves the other alone");
    entries = 23;
    for (entry = 0; entry < entries; entry = entry + 1) begin
      setting = log_good_setting(entry);
      reg_read(pair_reg(1, setting[39:32]), before_value);
      reg_write(pair_reg(0, setting[39:32]), setting[31:0]);
      reg_expect(pair_reg(0, setting[39:32]), setting[31:0], 32'hFFFF_FFFF);
      reg_expect(pair_reg(1, setting[39:32]), before_value, 32'hFFFF_FFFF);
      reg_write(pair_reg(1, setting[39:32]), setting[31:0]);
      reg_expect(pair_reg(1, setting[39:32]), setting[31:0], 32'hFFFF_FFFF);
    end
    reg_expect(pair_reg(0, 8'h6C), 32'd0, 32'hFFFF_FFFF);

    note("shadowed settings: the entry takes them, a write in lock waits for the next entry");
    reg_write(pair_reg(0, 8'h14), 32'd3);
    reg_write(pair_reg(0, 8'h1C), 32'h1010_1010);
    reg_write(pair_reg(0, 8'h30), 32'd12);
    reg_write(pair_reg(0, 8'h10), 32'd75);
    setup_boot(0);
    writes = log_st_writes1;
    enter_lock(0, 5, 64, 512);
    reg_expect(pair_reg(0, 8'h00), 32'd1, 32'hFFFF_FFFF);
    $sformat(text, "first entry copied %0d words into the checker, skew %0d", log_st_writes1 - writes,
             checker_release_cycle[0] - release_cycle[0]);
    note(text);
    if (log_st_writes1 - writes != 64) tb_error("the entry did not copy IMAGE_WORDS words");
    reg_write(pair_reg(0, 8'h08), 32'd9);
    reg_write(pair_reg(0, 8'h18), 32'd128);
    reg_write(pair_reg(0, 8'h0C), 32'd1024);
    reg_write(pair_reg(0, 8'h14), 32'd5);
    reg_write(pair_reg(0, 8'h10), 32'd50);
    reg_write(pair_reg(0, 8'h1C), 32'h1111_1111);
    reg_write(pair_reg(0, 8'h30), 32'd9);
    reg_expect(pair_reg(0, 8'h08), 32'd9, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h18), 32'd128, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h0C), 32'd1024, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h14), 32'd5, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h10), 32'd50, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h1C), 32'h1111_1111, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h30), 32'd9, 32'hFFFF_FFFF);
    reg_read(pair_reg(0, 8'h40), data);
    wait_change(pair_reg(0, 8'h40), data, 40000, data);
    repeat (30) @(posedge clk);
    $sformat(text, "checkpoint after the writes: skew %0d, %0d words compared",
             checker_release_cycle[0] - release_cycle[0], log_reads_last);
    note(text);
    if (checker_release_cycle[0] - release_cycle[0] != 5) tb_error("a SKEW write in lock took effect before the next entry");
    if (log_reads_last != 64) tb_error("an IMAGE_WORDS write in lock took effect before the next entry");

    note("BOOT is taken when the exit starts");
    boot = `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h480;
    reg_write(pair_reg(0, 8'h20), boot[31:0]);
    log_word0[1] = 64'd0;
    log_pc_seen = 4'd0;
    log_watch_pc = 1'b1;
    exit_lock(0);
    reg_expect(pair_reg(0, 8'h00), 32'd0, 32'hFFFF_FFFF);
    repeat (300) @(posedge clk);
    log_watch_pc = 1'b0;
    $sformat(text, "exit wrote checker PC 0x%016h, first retired 0x%016h", log_word0[1], log_first_pc[1]);
    note(text);
    if (log_word0[1] != boot || !log_pc_seen[1] || log_first_pc[1] != boot)
      tb_error("the checker did not restart at BOOT after the exit");

    note("the next entry takes the settings written in lock");
    ref_image_words(0, 128);
    writes = log_st_writes1;
    reads = log_st_reads1;
    request_mode(0, `CPO_MODE_LOCK);
    wait_mode(0, `CPO_MODE_LOCK, 100000);
    in_lock[0] = 1'b1;
    repeat (20) @(posedge clk);
    $sformat(text, "second entry copied %0d and verified %0d words, skew %0d", log_st_writes1 - writes,
             log_st_reads1 - reads, checker_release_cycle[0] - release_cycle[0]);
    note(text);
    if (checker_release_cycle[0] - release_cycle[0] != 9) tb_error("the entry did not take the new SKEW");
    if (log_st_writes1 - writes != 128 || log_st_reads1 - reads != 128)
      tb_error("the entry did not take the new IMAGE_WORDS");
    run_cycles(2000);
    exit_lock(0);
    expect_counters(0, 2, 2, 0);

    note("a third mode request finds the queue full");
    reg_write(pair_reg(0, 8'h18), 32'd512);
    ref_image_words(0, 512);
    request_mode(0, `CPO_MODE_LOCK);
    request_mode(0, `CPO_MODE_SPLIT);
    reg_expect(pair_reg(0, 8'h04), 32'h0000_1000, 32'h0003_1003);
    reg_refused(pair_reg(0, 8'h00), 32'd1, 4'hF);
    reg_expect(pair_reg(0, 8'h50), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h00), 32'd0, 32'hFFFF_FFFF);
    wait_mode(0, `CPO_MODE_SPLIT, 200000);
    expect_counters(0, 3, 3, 0);

    note("pair 1 in fault mode: mode requests and bad clears are refused, the summary names it");
    reg_write(pair_reg(1, 8'h1C), 32'h1010_1008);
    setup_boot(1);
    core_hang(3, 1'b1, 1'b0);
    request_mode(1, `CPO_MODE_LOCK);
    wait_fault(20000);
    log_expect_fault(1, `CPO_CAUSE_TMO_DRAIN, `CPO_PH_EN_DRAIN, 32'h0000_001F, 1);
    reg_expect(12'h00C, 32'h0000_000A, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, 8'h6C), 32'd0, 32'hFFFF_FFFF);
    reg_refused(pair_reg(1, 8'h00), 32'd0, 4'hF);
    reg_refused(pair_reg(1, 8'h00), 32'd1, 4'hF);
    reg_expect(pair_reg(1, 8'h50), 32'd2, 32'hFFFF_FFFF);
    reg_refused(pair_reg(1, 8'h6C), 32'd2, 4'hF);
    reg_read(pair_reg(1, 8'h04), data);
    reg_read(pair_reg(1, 8'h60), before_value);
    $sformat(text, "after FAULT_CLEAR = 2: STATUS 0x%08h FAULT_CAUSE 0x%08h", data, before_value);
    note(text);
    repeat (300) @(posedge clk);
    reg_read(pair_reg(1, 8'h04), data);
    reg_read(pair_reg(1, 8'h64), before_value);
    $sformat(text, "300 cycles later: STATUS 0x%08h FAULT_DETAIL 0x%08h", data, before_value);
    note(text);
    reg_refused(pair_reg(1, 8'h6C), 32'd1, 4'b0111);
    reg_refused(pair_reg(0, 8'h6C), 32'd1, 4'hF);
    reg_expect(pair_reg(0, 8'h04), 32'd0, 32'hFFFF_FFFF);
    core_hang(3, 1'b0, 1'b0);
    log_clear_restart(1, `TB_CODE_BASE, `TB_CODE_BASE + `TB_CODE_STRIDE);
    reg_expect(12'h00C, 32'h0000_0004, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, 8'h50), 32'd2, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, 8'h48), 32'd0, 32'hFFFF_FFFF);
    run_cycles(1000);
  end
endtask

// Values read from the register header, by table entry
reg [31:0] log_header[0:159];

function automatic [31:0] log_hdr(input [8*40-1:0] name);
  integer entry;
  begin
    log_hdr = 32'hDEAD_BEEF;
    for (entry = 0; entry < 159; entry = entry + 1)
      if (log_hdr_name(entry) == name) log_hdr = log_header[entry];
  end
endfunction

// The register header against the specification and against the block
task automatic test_regs_header;
  integer file;
  integer status;
  integer entry;
  integer entries;
  integer lines;
  integer matched;
  integer wrong;
  reg [8*200-1:0] line;
  reg [8*40-1:0] name;
  reg [31:0] value;
  reg [8*256-1:0] path;
  reg [159:0] found;
  reg [31:0] data;
  reg [11:0] base;
  reg [31:0] offset;
  reg [31:0] low;
  reg [31:0] high;
  reg [31:0] mask;
  integer pair;
  reg [8*128-1:0] text;
  begin
    if (!$value$plusargs("HEADER=%s", path)) path = "sw/include/cpo_regs.h";
    file = $fopen(path, "r");
    if (file == 0) fail("the register header can't be opened");
    entries = 159;
    found = 160'd0;
    lines = 0;
    matched = 0;
    wrong = 0;
    note("reading the register header");
    while (!$feof(file)) begin
      line = 0;
      status = $fgets(line, file);
      if (status > 0) begin
        lines = lines + 1;
        value = 32'd0;
        name = 0;
        status = $sscanf(line, "#define %s 0x%h", name, value);
        if (status != 2) status = $sscanf(line, "#define %s %d", name, value);
        if (status == 2)
          for (entry = 0; entry < entries; entry = entry + 1)
            if (log_hdr_name(entry) == name) begin
              if (found[entry]) tb_error("the header defines a name twice");
              found[entry] = 1'b1;
              log_header[entry] = value;
              matched = matched + 1;
              if (value != log_hdr_value(entry)) begin
                $display("[%0d] header %0s is 0x%08h, the specification gives 0x%08h", cycle, name, value,
                         log_hdr_value(entry));
                wrong = wrong + 1;
              end
            end
      end
    end
    $fclose(file);
    $sformat(text, "%0d header lines, %0d of %0d specified names found, %0d differ", lines, matched,
             entries, wrong);
    note(text);
    for (entry = 0; entry < entries; entry = entry + 1)
      if (!found[entry]) $display("[%0d] header lacks %0s", cycle, log_hdr_name(entry));
    if (matched != entries) tb_error("the header lacks a name of the register map");
    if (wrong != 0) tb_error("a header value differs from the specification");

    note("reading the block at the header's offsets");
    reg_expect(log_hdr("CPO_REG_ID"), log_hdr("CPO_ID_VALUE"), 32'hFFFF_FFFF);
    reg_expect(log_hdr("CPO_REG_VERSION"), log_hdr("CPO_VERSION_VALUE"), 32'hFFFF_FFFF);
    reg_read(log_hdr("CPO_REG_CYCLE"), data);
    if (data != apb_cycle[31:0]) tb_error("CYCLE at the header's offset does not count cycles");
    reg_read(log_hdr("CPO_REG_FAULT_SUMMARY"), data);
    if (((data & log_hdr("CPO_FAULT_SUMMARY_RAILS_MASK")) >> log_hdr("CPO_FAULT_SUMMARY_RAILS_SHIFT")) !=
        log_hdr("CPO_FAULT_RAILS_OK"))
      tb_error("the FAULT_SUMMARY rails field does not read the header's OK code");
    if (log_hdr("CPO_PAIR_BASE") + log_hdr("CPO_PAIRS") * log_hdr("CPO_PAIR_STRIDE") > log_hdr("CPO_APB_SPAN"))
      tb_error("the pair blocks do not fit the header's APB span");

    // Every pair register named by the header answers without PSLVERR in both pairs
    for (pair = 0; pair < 2; pair = pair + 1)
      for (entry = 10; entry < 36; entry = entry + 1) begin
        base = log_hdr("CPO_PAIR_BASE") + pair * log_hdr("CPO_PAIR_STRIDE");
        apb_command(1'b0, base + log_header[entry], 32'd0, 4'h0, `TB_APB_OKAY, 1'b0, 32'd0, 32'd0);
      end

    note("reset values, ranges and masks at the header's offsets");
    base = log_hdr("CPO_PAIR_BASE");
    reg_expect(base + log_hdr("CPO_REG_MODE_REQ"), log_hdr("CPO_MODE_REQ_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_SKEW"), log_hdr("CPO_SKEW_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_INTERVAL"), log_hdr("CPO_INTERVAL_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_WATERMARK"), log_hdr("CPO_WATERMARK_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_RETRY_LIMIT"), log_hdr("CPO_RETRY_LIMIT_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_IMAGE_WORDS"), log_hdr("CPO_IMAGE_WORDS_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_TIMEOUT"), log_hdr("CPO_TIMEOUT_RESET"), 32'hFFFF_FFFF);
    reg_expect(base + log_hdr("CPO_REG_IDLE"), log_hdr("CPO_IDLE_RESET"), 32'hFFFF_FFFF);
    for (entry = 0; entry < 6; entry = entry + 1) begin
      case (entry)
        0: begin
          offset = log_hdr("CPO_REG_SKEW");
          low = log_hdr("CPO_SKEW_MIN");
          high = log_hdr("CPO_SKEW_MAX");
          mask = log_hdr("CPO_SKEW_MASK");
        end
        1: begin
          offset = log_hdr("CPO_REG_INTERVAL");
          low = log_hdr("CPO_INTERVAL_MIN");
          high = log_hdr("CPO_INTERVAL_MAX");
          mask = log_hdr("CPO_INTERVAL_MASK");
        end
        2: begin
          offset = log_hdr("CPO_REG_WATERMARK");
          low = log_hdr("CPO_WATERMARK_MIN");
          high = log_hdr("CPO_WATERMARK_MAX");
          mask = log_hdr("CPO_WATERMARK_MASK");
        end
        3: begin
          offset = log_hdr("CPO_REG_RETRY_LIMIT");
          low = log_hdr("CPO_RETRY_LIMIT_MIN");
          high = log_hdr("CPO_RETRY_LIMIT_MAX");
          mask = log_hdr("CPO_RETRY_LIMIT_MASK");
        end
        4: begin
          offset = log_hdr("CPO_REG_IMAGE_WORDS");
          low = log_hdr("CPO_IMAGE_WORDS_MIN");
          high = log_hdr("CPO_IMAGE_WORDS_MAX");
          mask = log_hdr("CPO_IMAGE_WORDS_MASK");
        end
        default: begin
          offset = log_hdr("CPO_REG_IDLE");
          low = log_hdr("CPO_IDLE_LOG_MIN");
          high = log_hdr("CPO_IDLE_LOG_MAX");
          mask = log_hdr("CPO_IDLE_MASK");
        end
      endcase
      reg_read(base + offset, data);
      reg_write(base + offset, low);
      reg_expect(base + offset, low, 32'hFFFF_FFFF);
      reg_write(base + offset, high);
      reg_expect(base + offset, high, 32'hFFFF_FFFF);
      if (high + 1 <= mask)
        apb_command(1'b1, base + offset, high + 1, 4'hF, `TB_APB_REFUSED, 1'b0, 32'd0, 32'd0);
      if (low > 0) apb_command(1'b1, base + offset, low - 1, 4'hF, `TB_APB_REFUSED, 1'b0, 32'd0, 32'd0);
      apb_command(1'b1, base + offset, (mask + 1) | low, 4'hF, `TB_APB_REFUSED, 1'b0, 32'd0, 32'd0);
      reg_write(base + offset, data);
    end
    offset = log_hdr("CPO_REG_TIMEOUT");
    data = (log_hdr("CPO_TIMEOUT_LOG_MIN") << log_hdr("CPO_TIMEOUT_DRAIN_SHIFT")) |
        (log_hdr("CPO_TIMEOUT_LOG_MAX") << log_hdr("CPO_TIMEOUT_FLUSH_SHIFT")) |
        (log_hdr("CPO_TIMEOUT_LOG_MIN") << log_hdr("CPO_TIMEOUT_STATE_SHIFT")) |
        (log_hdr("CPO_TIMEOUT_LOG_MAX") << log_hdr("CPO_TIMEOUT_GATE_SHIFT"));
    reg_write(base + offset, data);
    reg_expect(base + offset, data, log_hdr("CPO_TIMEOUT_DRAIN_MASK") | log_hdr("CPO_TIMEOUT_FLUSH_MASK") |
               log_hdr("CPO_TIMEOUT_STATE_MASK") | log_hdr("CPO_TIMEOUT_GATE_MASK"));
    apb_command(1'b1, base + offset, data + (1 << log_hdr("CPO_TIMEOUT_FLUSH_SHIFT")), 4'hF,
                `TB_APB_REFUSED, 1'b0, 32'd0, 32'd0);
    reg_write(base + offset, log_hdr("CPO_TIMEOUT_RESET"));

    note("the offline bits of STATUS and CNT_OFFLINE_DENY, by the header's offsets and masks");
    reg_expect(base + log_hdr("CPO_REG_CNT_OFFLINE_DENY"), 32'd0, 32'hFFFF_FFFF);
    offline_take(1);
    reg_read(base + log_hdr("CPO_REG_STATUS"), data);
    if (((data & log_hdr("CPO_STATUS_OFFLINE_ODD_MASK")) >> log_hdr("CPO_STATUS_OFFLINE_ODD_SHIFT")) != 1 ||
        ((data & log_hdr("CPO_STATUS_OFFLINE_EVEN_MASK")) >> log_hdr("CPO_STATUS_OFFLINE_EVEN_SHIFT")) != 0)
      tb_error("the STATUS offline bits do not show core 1 alone offline");
    offline_denied(0);
    reg_expect(base + log_hdr("CPO_REG_CNT_OFFLINE_DENY"), 32'd1, 32'hFFFF_FFFF);
    offline_release(1);
    offline_expect_outcome(1, 2'd0);
    reg_read(base + log_hdr("CPO_REG_STATUS"), data);
    if ((data & (log_hdr("CPO_STATUS_OFFLINE_ODD_MASK") | log_hdr("CPO_STATUS_OFFLINE_EVEN_MASK"))) != 0)
      tb_error("a STATUS offline bit is still set after the release");

    note("STATUS and MODE_REQ fields in lock, by the header's shifts and masks");
    setup_boot(0);
    enter_lock(0, 2, 64, 1024);
    reg_read(base + log_hdr("CPO_REG_STATUS"), data);
    if (((data & log_hdr("CPO_STATUS_MODE_MASK")) >> log_hdr("CPO_STATUS_MODE_SHIFT")) != log_hdr("CPO_MODE_LOCK"))
      tb_error("the STATUS mode field does not read LOCK");
    if (((data & log_hdr("CPO_STATUS_PHASE_MASK")) >> log_hdr("CPO_STATUS_PHASE_SHIFT")) !=
        log_hdr("CPO_PH_LOCK"))
      tb_error("the STATUS phase field does not read CPO_PH_LOCK");
    reg_read(base + log_hdr("CPO_REG_MODE_REQ"), data);
    if (((data & log_hdr("CPO_MODE_REQ_MODE_MASK")) >> log_hdr("CPO_MODE_REQ_MODE_SHIFT")) !=
        log_hdr("CPO_MODE_LOCK"))
      tb_error("MODE_REQ does not read the lock request");
    exit_lock(0);
    reg_read(base + log_hdr("CPO_REG_STATUS"), data);
    if (((data & log_hdr("CPO_STATUS_PHASE_MASK")) >> log_hdr("CPO_STATUS_PHASE_SHIFT")) !=
        log_hdr("CPO_PH_SPLIT"))
      tb_error("the STATUS phase field does not read CPO_PH_SPLIT");
  end
endtask

// Boot addresses for the fault-clear checks
`define LOG_PBOOT (`TB_CODE_BASE + 64'h340)
`define LOG_BOOT (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h5C0)

// Rollbacks past the retry limit, from the comparator and from a checkpoint compare
task automatic test_fault_retry_limit;
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    log_set_boot(0, `LOG_PBOOT, `LOG_BOOT);
    note("retry limit 1, every retire beat of the checker corrupted");
    reg_write(pair_reg(0, 8'h14), 32'd1);
    enter_lock(0, 2, 64, 4096);
    run_cycles(1000);
    core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd1, 1'b1);
    wait_fault(200000);
    log_expect_fault(0, `CPO_CAUSE_RETRY_LIMIT, 32'd0, 32'h8000_0000, 1);
    reg_expect(pair_reg(0, 8'h44), 32'd2, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, 8'h74), 32'd1 << `CPO_LANE_RETIRE, 32'd1 << `CPO_LANE_RETIRE);
    core_disarm(1);
    log_clear_restart(0, `LOG_PBOOT, `LOG_BOOT);
    run_cycles(1000);

    note("retry limit 0, a checkpoint compare that finds word 77 different");
    reg_write(pair_reg(0, 8'h14), 32'd0);
    enter_lock(0, 4, 128, 1024);
    run_cycles(2000);
    core_inject(1, `TB_INJ_ST_RDATA, cycle, 10'd77, 6'd9, 1'b0);
    wait_fault(100000);
    log_expect_fault(0, `CPO_CAUSE_RETRY_LIMIT, 32'h8000_004D, 32'h8000_03FF, 1);
    reg_read(pair_reg(0, 8'h44), data);
    $sformat(text, "%0d rollbacks counted since reset, 2 of them before the clear", data);
    note(text);
    if (data != 3) tb_error("CNT_ROLLBACK did not count the rollback that became a fault");
    note("new boot addresses written in fault mode are taken by the clear");
    log_set_boot(0, `TB_CODE_BASE + 64'h7F0, `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h104);
    log_clear_restart(0, `TB_CODE_BASE + 64'h7F0, `TB_CODE_BASE + `TB_CODE_STRIDE + 64'h104);
    run_cycles(2000);
  end
endtask

// A drain, a flush and a state transfer that never finish, one class at a time
task automatic test_fault_timeouts;
  integer class_index;
  reg [3:0] cause;
  reg [4:0] phase;
  reg [63:0] began;
  integer elapsed;
  integer slack;
  reg [31:0] rollbacks;
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    log_set_boot(0, `LOG_PBOOT, `LOG_BOOT);
    reg_write(pair_reg(0, 8'h14), 32'd3);
    for (class_index = 0; class_index < 3; class_index = class_index + 1) begin
      reg_write(pair_reg(0, 8'h1C), (class_index == 0) ? 32'h1414_1408 :
                (class_index == 1) ? 32'h1414_0814 : 32'h1408_1414);
      enter_lock(0, 3, 64, 1024);
      run_cycles(1500);
      reg_read(pair_reg(0, 8'h44), rollbacks);
      slack = 0;
      if (class_index == 0) begin
        note("both cores stop acknowledging drains, the next checkpoint hangs");
        core_hang(0, 1'b1, 1'b0);
        core_hang(1, 1'b1, 1'b0);
        cause = `CPO_CAUSE_TMO_DRAIN;
        phase = `CPO_PH_CK_DRAIN;
      end else if (class_index == 1) begin
        note("both cores stop acknowledging flushes, then a divergence starts a rollback");
        core_hang(0, 1'b0, 1'b1);
        core_hang(1, 1'b0, 1'b1);
        core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd17, 1'b0);
        cause = `CPO_CAUSE_TMO_FLUSH;
        phase = `CPO_PH_RB_FLUSH;
      end else begin
        note("both cores stop answering state reads, the next checkpoint compare hangs");
        log_trace = 1'b1;
        core_slot[0].core.hang_state = 1'b1;
        core_slot[1].core.hang_state = 1'b1;
        cause = `CPO_CAUSE_TMO_STATE;
        phase = `CPO_PH_CK_COMPARE;
        slack = 2;
      end
      wait_fault(40000);
      began = (class_index == 0) ? drain_rise_cycle[0] : (class_index == 1) ? flush_rise_cycle[0] :
          log_both_ack_cycle;
      elapsed = fault_cycle - began;
      $sformat(text, "phase began by cycle %0d, fault in cycle %0d, %0d cycles against a limit of 256",
               began, fault_cycle, elapsed);
      note(text);
      if (elapsed > 256 + 4 + slack || elapsed < 256 - 2)
        tb_error("the timeout fault did not come 2^k to 2^k + 4 cycles after its phase began");
      log_expect_fault(0, cause, phase, 32'h0000_001F, 1);
      repeat (50) @(posedge clk);
      reg_read(pair_reg(0, 8'h44), data);
      $sformat(text, "CNT_ROLLBACK went from %0d to %0d", rollbacks, data);
      note(text);
      if (data != rollbacks + (class_index == 1)) tb_error("the timeout fault also counted a rollback");
      core_hang(0, 1'b0, 1'b0);
      core_hang(1, 1'b0, 1'b0);
      core_disarm(1);
      core_slot[0].core.hang_state = 1'b0;
      core_slot[1].core.hang_state = 1'b0;
      log_clear_restart(0, `LOG_PBOOT, `LOG_BOOT);
      run_cycles(1000);
    end
  end
endtask

// A gate that can't drain after an exit, and drained writes that get SLVERR
task automatic test_fault_gate_write;
  reg [63:0] began;
  reg [63:0] start;
  integer elapsed;
  integer held;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    log_set_boot(0, `LOG_PBOOT, `LOG_BOOT);
    reg_write(pair_reg(0, 8'h1C), 32'h0814_1414);
    enter_lock(0, 2, 64, 1024);
    run_cycles(3000);
    note("the fabric stops taking writes, then the pair leaves lock");
    pair_slot[0].mem.write_stall = 1'b1;
    exit_lock(0);
    began = both_release_cycle[0];
    held = pair_slot[0].ref_model.ln_commit - pair_slot[0].ref_model.ln_head;
    $sformat(text, "exit released in cycle %0d with %0d committed lines left in the gate", began, held);
    note(text);
    if (held == 0) tb_error("no committed line was left in the gate at the exit");
    wait_fault(5000);
    elapsed = fault_cycle - began;
    $sformat(text, "gate timeout fault in cycle %0d, %0d cycles after the release, limit 256", fault_cycle,
             elapsed);
    note(text);
    if (elapsed > 256 + 4 || elapsed < 256 - 2)
      tb_error("the gate timeout did not come 2^k to 2^k + 4 cycles after the release");
    log_expect_fault(0, `CPO_CAUSE_TMO_GATE, `CPO_PH_SPLIT, 32'h0000_001F, 1);

    note("the drain goes on in fault mode, and its first write gets SLVERR");
    fabric_error_at(0, 0);
    pair_slot[0].mem.write_stall = 1'b0;
    start = cycle;
    while (fabric_errors_sent(0) == 0) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("the fabric never answered with an error");
    end
    repeat (40) @(posedge clk);
    note("the second fault counts and keeps the first record");
    log_expect_fault(0, `CPO_CAUSE_TMO_GATE, `CPO_PH_SPLIT, 32'h0000_001F, 2);
    start = cycle;
    while (pair_slot[0].ref_model.ln_head != pair_slot[0].ref_model.ln_commit) begin
      @(posedge clk);
      if (cycle - start > 40000) fail("the gate stopped draining in fault mode");
    end
    log_clear_restart(0, `LOG_PBOOT, `LOG_BOOT);
    run_cycles(1000);

    note("an error response to a line drained after an exit");
    reg_write(pair_reg(0, 8'h1C), 32'h1414_1414);
    enter_lock(0, 2, 64, 1024);
    run_cycles(3000);
    pair_slot[0].mem.write_stall = 1'b1;
    exit_lock(0);
    fabric_error_at(0, 0);
    pair_slot[0].mem.write_stall = 1'b0;
    wait_fault(20000);
    log_expect_fault(0, `CPO_CAUSE_WRITE_ERROR, `CPO_PH_SPLIT, 32'h0000_001F, 1);
    start = cycle;
    while (pair_slot[0].ref_model.ln_head != pair_slot[0].ref_model.ln_commit) begin
      @(posedge clk);
      if (cycle - start > 40000) fail("the gate stopped draining in fault mode");
    end
    log_clear_restart(0, `LOG_PBOOT, `LOG_BOOT);
    run_cycles(1000);
  end
endtask

// Replay entries that the re-executed program never asks for
task automatic test_fault_replay_unused;
  reg [63:0] start;
  reg [63:0] changed;
  integer elapsed;
  integer discarded;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    log_set_boot(0, `LOG_PBOOT, `LOG_BOOT);
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd40, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd40, 10'd0);
    reg_write(pair_reg(0, 8'h1C), 32'h0814_1414);
    enter_lock(0, 3, 64, 4096);
    run_cycles(2000);
    start = cycle;
    while (pair_slot[0].ref_model.pending_dld < 2) begin
      @(posedge clk);
      if (cycle - start > 50000) fail("no epoch with two device loads");
    end
    note("diverging the checker with device reads in the open epoch");
    core_inject(1, `TB_INJ_RETIRE, cycle, 10'd0, 6'd7, 1'b0);
    log_wait_restore_end(64, 20000);
    @(negedge clk);
    changed = cycle;
    note("taking the device loads out of both programs before the release");
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd0, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd0, 10'd0);
    discarded = pair_slot[0].ref_model.discarded_dld;
    wait_fault(20000);
    elapsed = fault_cycle - release_cycle[0];
    $sformat(text, "rollback released in cycle %0d, fault in cycle %0d, %0d cycles, limit 256",
             release_cycle[0], fault_cycle, elapsed);
    note(text);
    if (release_cycle[0] <= changed) tb_error("the release came before the programs were changed");
    if (elapsed > 256 + 4 || elapsed < 256 - 2)
      tb_error("the unused replay entries did not fault 2^g cycles after the release");
    log_expect_fault(0, `CPO_CAUSE_REPLAY_UNUSED, `CPO_PH_LOCK, 32'h0000_001F, 1);
    run_cycles(500);
    log_check_pops(discarded + log_inflight_popped);
    log_clear_restart(0, `LOG_PBOOT, `LOG_BOOT);
    run_cycles(2000);
    check_device_pops = 1'b0;
    halt_all();
    wait_quiet(60000);
    wait_fabric_idle(200000);
    log_check_pops(discarded + log_inflight_popped);
  end
endtask

`undef LOG_PBOOT
`undef LOG_BOOT

// Run the test named by test_name if it belongs here
task automatic run_log_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "replay_diverge": test_replay_diverge();
      "slow_device_ckpt": test_slow_device_ckpt();
      "doorbell_status": test_doorbell_status();
      "entry_verify_mismatch": test_entry_verify_mismatch();
      "ckpt_compare_mismatch": test_ckpt_compare_mismatch();
      "irq_release_cycle": test_irq_release_cycle();
      "irq_toggle_skew16": test_irq_toggle_skew16();
      "selftest_count": test_selftest_count();
      "selftest_real_mismatch": test_selftest_real_mismatch();
      "regs_all": test_regs_all();
      "regs_header": test_regs_header();
      "fault_retry_limit": test_fault_retry_limit();
      "fault_timeouts": test_fault_timeouts();
      "fault_gate_write": test_fault_gate_write();
      "fault_replay_unused": test_fault_replay_unused();
      default: found = 1'b0;
    endcase
  end
endtask
