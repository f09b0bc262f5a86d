// Tests of single faults in control logic, included in tb_tests.svh

// A fault clear that meets a checker still draining and flushing after a rollback timed out
task automatic test_clear_pending_flush;
  reg [31:0] data;
  reg cleared;
  reg held;
  begin
    setup_boot(0);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h1010_0810);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    enter_lock(0, 3, 64, 65536);
    run_cycles(1500);

    note("diverging the checker, which then hangs in its rollback drain and flush");
    core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd3, 1'b0);
    wait_injection(1, 10000);
    core_hang(1, 1'b1, 1'b1);
    wait_fault(20000);
    in_lock[0] = 1'b0;
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_TMO_FLUSH},
               32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_DETAIL), {27'd0, `CPO_PH_RB_FLUSH}, 32'h0000_001F);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd1, 32'hFFFF_FFFF);
    if (!core_flush_req[1] || core_flush_ack[1])
      tb_error("the checker's flush request is not pending in the fault");

    // Release the checker a few cycles after the clear, so the clear starts with the
    // checker undrained and its flush still unacknowledged
    note("clearing the fault, then letting the checker finish");
    core_disarm(1);
    reg_write(pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1);
    cleared = 1'b0;
    fork
      begin
        repeat (12) @(posedge clk);
        core_hang(1, 1'b0, 1'b0);
      end
      while (!cleared) begin
        held = core_flush_req[1] && !core_flush_ack[1];
        @(posedge clk);
        if (held && !core_flush_req[1])
          tb_error("the checker's flush request fell before its acknowledge");
      end
      begin
        wait_mode(0, `CPO_MODE_SPLIT, 100000);
        cleared = 1'b1;
      end
    join
    reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(`CPO_REG_FAULT_SUMMARY, 32'h0000_0004, 32'hFFFF_FFFF);
    if (fault_o !== `CPO_FAULT_OK) tb_error("fault_o reports a fault after the clear");
    run_cycles(2000);
    reg_read(pair_reg(0, `CPO_REG_STATUS), data);
    if (data != 32'd0) tb_error("the pair left split mode after the clear");
  end
endtask

// A comparator lane stuck clean is found by the self-test
// The testbench holds the AW lane's stage-1 flags at zero, as a stuck flop would.
task automatic test_selftest_stuck_lane;
  reg [31:0] data;
  begin
    setup_boot(0);
    enter_lock(0, 4, 64, 4096);
    run_cycles(500);
    reg_read(pair_reg(0, `CPO_REG_CNT_SELFTEST), data);
    if (data == 32'd0) tb_error("no self-test injection before the lane was stuck");
    expect_no_fault(0);

    note("holding the AW lane flags of pair 0 at zero");
    force dut.g_pair[0].u_pair.u_cmp.aw_part_reg = '0;
    wait_fault(20000);
    release dut.g_pair[0].u_pair.u_cmp.aw_part_reg;
    in_lock[0] = 1'b0;
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), {1'b1, 27'd0, `CPO_CAUSE_SELFTEST},
               32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd1, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_STATUS), {30'd0, `CPO_MODE_FAULT}, 32'h0000_0003);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(1, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);

    note("clearing the fault");
    clear_fault(0);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);
    run_cycles(2000);
  end
endtask

// Every rollback writes the image into both cores, words 0 to N-1 in the same cycles
task automatic test_rollback_restore_words;
  integer iteration;
  integer words;
  integer written[0:1];
  integer core;
  reg [31:0] count;
  reg restored;
  reg [8*128-1:0] text;
  begin
    words = 64;
    setup_boot(0);
    enter_lock(0, 5, words, 65536);
    for (iteration = 0; iteration < 3; iteration = iteration + 1) begin
      run_cycles(1500);
      reg_read(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count);
      core_inject(1, `TB_INJ_RETIRE, cycle + 64'd20, 10'd0, 6'd7, 1'b0);
      wait_injection(1, 10000);
      written[0] = 0;
      written[1] = 0;
      restored = 1'b0;
      fork
        begin
          wait_change(pair_reg(0, `CPO_REG_CNT_ROLLBACK), count, 20000, count);
          wait_mode(0, `CPO_MODE_LOCK, 100000);
          restored = 1'b1;
        end
        while (!restored) begin
          @(posedge clk);
          for (core = 0; core < 2; core = core + 1)
            if (core_st_valid[core] && core_st_ready[core] && core_st_write[core]) begin
              if (core_st_addr[core*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W] != written[core])
                tb_error("a restore wrote a word out of order");
              written[core] = written[core] + 1;
            end
          if (core_st_write[1:0] == 2'b11 && core_st_valid[1:0] != 2'b00 &&
              core_st_valid[1:0] != 2'b11)
            tb_error("a restore word did not go to both cores in the same cycle");
        end
      join
      $sformat(text, "rollback %0d wrote %0d words to the primary and %0d to the checker",
               iteration + 1, written[0], written[1]);
      note(text);
      if (written[0] != words || written[1] != words)
        tb_error("a rollback did not write every image word into both cores");
      reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), iteration + 1, 32'hFFFF_FFFF);
    end
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd3, 32'hFFFF_FFFF);
    expect_no_fault(0);
  end
endtask

// Run the test named by test_name if it belongs here
task automatic run_extra_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "clear_pending_flush": test_clear_pending_flush();
      "selftest_stuck_lane": test_selftest_stuck_lane();
      "rollback_restore_words": test_rollback_restore_words();
      default: found = 1'b0;
    endcase
  end
endtask
