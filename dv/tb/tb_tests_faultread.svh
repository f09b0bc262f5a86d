// Reads in flight at a fault

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`define FAULTREAD_PBOOT (`TB_CODE_BASE + 64'h2C0)
`define FAULTREAD_BOOT (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h6A0)
`define FAULTREAD_DEPTH 16

// Follow the primary's reads of pair 0
reg faultread_track;
reg faultread_watch;
reg faultread_held;
reg [63:0] faultread_armed;
reg [63:0] faultread_drain_rise;
reg [39:0] faultread_start[0:64*`FAULTREAD_DEPTH-1];
reg [2:0] faultread_size[0:64*`FAULTREAD_DEPTH-1];
reg [7:0] faultread_len[0:64*`FAULTREAD_DEPTH-1];
integer faultread_head[0:63];
integer faultread_tail[0:63];
integer faultread_beat[0:63];
integer faultread_checked;
integer faultread_dropped;
integer faultread_kept;
integer faultread_mixed;
integer faultread_unknown;
integer faultread_wrong;
integer faultread_retired;
integer faultread_epoch_errors;

initial begin
  faultread_track = 1'b0;
  faultread_watch = 1'b0;
  faultread_held = 1'b0;
end

// Start following the primary's reads at its next drain, when none is outstanding
task automatic faultread_follow;
  integer id;
  begin
    for (id = 0; id < 64; id = id + 1) begin
      faultread_head[id] = 0;
      faultread_tail[id] = 0;
      faultread_beat[id] = 0;
    end
    faultread_unknown = 0;
    wait (core_drain_ack[0] === 1'b1);
    @(negedge clk);
    faultread_track = 1'b1;
  end
endtask

// Clear the counters of one round
task automatic faultread_arm;
  begin
    faultread_checked = 0;
    faultread_dropped = 0;
    faultread_kept = 0;
    faultread_mixed = 0;
    faultread_wrong = 0;
    faultread_retired = 0;
    faultread_epoch_errors = -1;
    faultread_drain_rise = 64'd0;
    faultread_held = 1'b0;
    faultread_armed = cycle;
    faultread_watch = 1'b1;
  end
endtask

// Check one R beat of the primary against the committed image and the discarded epoch
task automatic faultread_check_beat(input integer id, input [127:0] data);
  integer slot;
  reg [39:0] addr;
  reg [11:0] index;
  reg [127:0] lanes;
  reg [127:0] committed;
  reg [127:0] open;
  reg [127:0] changed;
  begin
    slot = id * `FAULTREAD_DEPTH + faultread_head[id] % `FAULTREAD_DEPTH;
    addr = pair_slot[0].ref_model.beat_addr(faultread_start[slot], faultread_size[slot], faultread_beat[id]);
    if (pair_slot[0].ref_model.is_memory(addr) && faultread_beat[id] < 4) begin
      index = pair_slot[0].ref_model.beat_index(addr);
      lanes = strb_bits(lane_mask(addr, faultread_size[slot]) & ~pair_slot[0].ref_model.loose[index]);
      committed = pair_slot[0].ref_model.rmem[index];
      open = pair_slot[0].ref_model.vmem[index];
      changed = (open ^ committed) & lanes;
      faultread_checked = faultread_checked + 1;

      // Require the committed byte wherever the discarded epoch wrote nothing
      if (((data ^ committed) & lanes & ~changed) != 128'd0) begin
        faultread_wrong = faultread_wrong + 1;
        $display("[%0d] faultread: read id %h at %h: %h, committed %h", cycle, id, addr, data & lanes,
                 committed & lanes);
      end

      // Sort the beats that met a discarded byte
      if (changed != 128'd0) begin
        if (((data ^ committed) & changed) == 128'd0) faultread_dropped = faultread_dropped + 1;
        else if (((data ^ open) & changed) == 128'd0) faultread_kept = faultread_kept + 1;
        else faultread_mixed = faultread_mixed + 1;
      end
    end
  end
endtask

always @(negedge clk) begin : faultread_monitor
  integer id;
  integer slot;
  reg [3:0] kind;
  if (faultread_track && rst_n) begin
    // Count normal retires once the primary has seen its drain request
    if (faultread_watch && faultread_held)
      for (slot = 0; slot < `CPO_RET_SLOTS; slot = slot + 1)
        if (core_ret_valid[slot]) begin
          kind = core_ret_insn[slot*32+4+:4];
          if (kind != `TB_K_DLD) begin
            faultread_retired = faultread_retired + 1;
            $display("[%0d] faultread: primary retired kind %0d pc %h while held since %0d", cycle, kind,
                     core_ret_pc[slot*`CPO_RET_PC_W+:`CPO_RET_PC_W], faultread_drain_rise);
          end
        end

    // Note the first cycle of each drain of the primary
    if (faultread_watch && core_drain_req[0] && !faultread_held) begin
      faultread_drain_rise = cycle;
      faultread_epoch_errors = pair_slot[0].ref_model.epoch_read_errors;
    end
    faultread_held = core_drain_req[0];

    // Record reads as the primary issues them
    if (s_axi_arvalid[0] && s_axi_arready[0]) begin
      id = s_axi_arid[5:0];
      if (faultread_tail[id] - faultread_head[id] >= `FAULTREAD_DEPTH) begin
        $display("[%0d] faultread: id %h has %0d reads outstanding", cycle, id, faultread_tail[id] - faultread_head[id]);
        fail("faultread read list overflow");
      end
      slot = id * `FAULTREAD_DEPTH + faultread_tail[id] % `FAULTREAD_DEPTH;
      faultread_start[slot] = s_axi_araddr[39:0];
      faultread_size[slot] = s_axi_arsize[2:0];
      faultread_len[slot] = s_axi_arlen[7:0];
      faultread_tail[id] = faultread_tail[id] + 1;
    end

    // Check beats handed over once the fault shows
    if (s_axi_rvalid[0] && s_axi_rready[0]) begin
      id = s_axi_rid[5:0];
      if (faultread_head[id] == faultread_tail[id]) faultread_unknown = faultread_unknown + 1;
      else begin
        if (faultread_watch && fault_cycle > faultread_armed && cycle >= fault_cycle && core_drain_req[0])
          faultread_check_beat(id, s_axi_rdata[127:0]);
        slot = id * `FAULTREAD_DEPTH + faultread_head[id] % `FAULTREAD_DEPTH;
        if (faultread_beat[id] == faultread_len[slot]) begin
          faultread_beat[id] = 0;
          faultread_head[id] = faultread_head[id] + 1;
        end else faultread_beat[id] = faultread_beat[id] + 1;
      end
    end
  end
end

// Fault at retry limit 0 with write responses held, then check the reads still in flight
task automatic test_fault_discard_reads;
  integer round;
  integer met_total;
  integer base;
  reg [63:0] limit;
  reg [63:0] drain_rise;
  reg [31:0] mismatch_time;
  reg [8*128-1:0] text;
  begin
    log_set_boot(0, `FAULTREAD_PBOOT, `FAULTREAD_BOOT);
    reg_write(pair_reg(0, `CPO_REG_RETRY_LIMIT), 32'd0);
    met_total = 0;
    fork
      faultread_follow();
    join_none
    for (round = 0; round < 4; round = round + 1) begin
      enter_lock(0, 2, 64, 1024);
      run_cycles(600 + 97 * round);

      // Hold write responses so committed lines stay in the gate
      faultread_arm();
      note("holding the fabric's write responses");
      pair_slot[0].mem.b_hold = 1'b1;
      base = pair_slot[0].mem.writes_accepted;
      limit = cycle + 20000;
      while (pair_slot[0].mem.writes_accepted < base + 3) begin
        @(posedge clk);
        if (cycle > limit) fail("no drained write reached the fabric");
      end

      // Diverge the checker with slow reads, so that many return in fault mode
      fabric_timing(0, 10'd750, 30, 60);
      note("diverging the checker at retry limit 0");
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd10 + round, 10'd0, 6'd5, 1'b0);
      wait_fault(20000);
      drain_rise = faultread_drain_rise;
      in_lock[0] = 1'b0;
      core_disarm(1);
      run_cycles(200);
      reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_RETRY_LIMIT}, 32'hFFFF_FFFF);
      reg_read(pair_reg(0, `CPO_REG_MISMATCH_TIME), mismatch_time);
      note("releasing the write responses and clearing the fault");
      pair_slot[0].mem.b_hold = 1'b0;
      run_cycles(100);
      clear_fault(0);
      faultread_watch = 1'b0;
      fabric_timing(0, 10'd750, 2, 24);

      // Compare with the committed image and the drain rule
      $sformat(text, "round %0d: mismatch %0d, drain rose %0d, fault_o %0d, beats checked %0d, discarded bytes dropped %0d, kept %0d, mixed %0d, wrong %0d",
               round, mismatch_time, drain_rise, fault_cycle, faultread_checked, faultread_dropped,
               faultread_kept, faultread_mixed, faultread_wrong);
      note(text);
      if (drain_rise != mismatch_time + 64'd1)
        tb_error("the primary's drain request did not rise in MISMATCH_TIME + 1");
      if (fault_cycle != mismatch_time + 64'd4)
        tb_error("fault_o did not show the retry-limit fault in MISMATCH_TIME + 4");
      if (faultread_epoch_errors != 0)
        tb_error("a read taken before the fault returned other than the open epoch's bytes");
      if (faultread_wrong != 0) tb_error("a read in fault mode returned bytes other than the committed image");
      if (faultread_retired != 0) tb_error("the primary retired an instruction while it was held");
      if (faultread_unknown != 0) tb_error("an R beat of the primary matched no read it had issued");
      met_total = met_total + faultread_dropped + faultread_kept + faultread_mixed;
      run_cycles(600);
    end
    $sformat(text, "%0d beats in fault mode met a byte of the discarded epoch", met_total);
    note(text);
    if (met_total == 0) tb_error("no read in fault mode met a byte of the discarded epoch");
  end
endtask

`undef FAULTREAD_PBOOT
`undef FAULTREAD_BOOT
`undef FAULTREAD_DEPTH

// Run the test named by test_name if it belongs here
task automatic run_faultread_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "fault_discard_reads": test_fault_discard_reads();
      default: found = 1'b0;
    endcase
  end
endtask
