// Fault path tests, included in tb_tests.svh

`define FAULTPATH_PBOOT (`TB_CODE_BASE + 64'h340)
`define FAULTPATH_BOOT (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h5C0)

// Wait until pair 0's fabric port takes a write response with SLVERR or DECERR, and return in
// the second half of that cycle
task automatic faultpath_wait_b_error(input integer limit);
  reg [63:0] start;
  begin
    start = cycle;
    @(negedge clk);
    while (!(m_axi_bvalid[0] && m_axi_bready[0] && m_axi_bresp[1])) begin
      @(negedge clk);
      if (cycle - start > limit) fail("the fabric sent no error response in time");
    end
  end
endtask

// A drained write's error response during a rollback's restore, then FAULT_CLEAR in the first
// cycle the register file takes it
task automatic test_fault_restore_clear;
  integer words;
  integer core;
  integer offset;
  integer restored[0:1];
  reg [9:0] held_addr[0:1];
  reg held[0:1];
  reg clear_seen[0:1];
  reg errored;
  reg cleared;
  reg [63:0] start;
  reg [63:0] b_cycle;
  reg [63:0] clear_cycle;
  reg [9:0] addr;
  reg [8*128-1:0] text;
  begin
    words = 512;
    setup_boot(0);
    log_set_boot(0, `FAULTPATH_PBOOT, `FAULTPATH_BOOT);
    reg_write(pair_reg(0, `CPO_REG_WATERMARK), 32'd100);
    enter_lock(0, 3, words, 1024);
    run_cycles(2000);

    // Hold the drain so committed lines still wait when the restore runs
    note("the fabric stops taking writes while the checker diverges");
    pair_slot[0].mem.write_stall = 1'b1;
    run_cycles(150);
    core_inject(1, `TB_INJ_RETIRE, cycle + 64'd5, 10'd0, 6'd7, 1'b0);
    wait_injection(1, 10000);
    start = cycle;
    @(negedge clk);
    while (!(core_st_valid[0] && core_st_write[0] && core_st_addr[9:0] == 10'd0)) begin
      @(negedge clk);
      if (cycle - start > 20000) fail("no restore was seen");
    end
    if (pair_slot[0].ref_model.ln_commit == pair_slot[0].ref_model.ln_head)
      tb_error("no committed line waits in the gate during the restore");

    // Count restore words from word 0, and answer a drained write with SLVERR at word 40
    restored[0] = 0;
    restored[1] = 0;
    held[0] = 1'b0;
    held[1] = 1'b0;
    clear_seen[0] = 1'b0;
    clear_seen[1] = 1'b0;
    errored = 1'b0;
    cleared = 1'b0;
    b_cycle = 64'd0;
    clear_cycle = 64'd0;
    fork
      begin
        while (restored[0] < 40) @(negedge clk);
        note("restore at word 40, the next drained write gets SLVERR");
        fabric_error_at(0, 0);
        pair_slot[0].mem.write_stall = 1'b0;
        faultpath_wait_b_error(2000);
        b_cycle = cycle;
        errored = 1'b1;
        $sformat(text, "error response taken in cycle %0d, the fault is raised two cycles later",
                 b_cycle);
        note(text);
        log_word0[0] = 64'hFFFF_FFFF_FFFF_FFFF;
        log_word0[1] = 64'hFFFF_FFFF_FFFF_FFFF;
        log_pc_seen = 4'd0;
        log_watch_pc = 1'b1;

        // Place the clear's access phase in cycle b + 4
        repeat (2) @(negedge clk);
        reg_write(pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1);
        clear_cycle = apb_cycle;
        $sformat(text, "FAULT_CLEAR taken %0d cycles after the error response", clear_cycle - b_cycle);
        note(text);
        wait_mode(0, `CPO_MODE_SPLIT, 100000);
        in_lock[0] = 1'b0;
        cleared = 1'b1;
      end
      while (!cleared) begin
        offset = errored ? cycle - b_cycle : -1;
        if (offset == 3 && fault_o !== `CPO_FAULT_OK) tb_error("fault_o turned 2'b10 before cycle b + 4");
        if (offset == 4 && fault_o !== `CPO_FAULT_FATAL) tb_error("fault_o is not 2'b10 in cycle b + 4");
        for (core = 0; core < 2; core = core + 1) begin
          addr = core_st_addr[core*10+:10];
          if (core_st_valid[core] && core_st_write[core] && !clear_seen[core] && offset >= 3) begin
            if (offset == 3) begin
              held[core] = 1'b1;
              held_addr[core] = addr;
            end else if (addr != 10'd0 && addr != 10'd512 && (!held[core] || addr != held_addr[core]))
              tb_error("an image word was presented two or more cycles after the fault");
          end
          if (core_st_valid[core] && core_st_ready[core] && core_st_write[core]) begin
            if (!clear_seen[core] && offset > 3 && addr == 10'd0 &&
                core_st_wdata[core*64+:64] == ((core == 0) ? `FAULTPATH_PBOOT : `FAULTPATH_BOOT))
              clear_seen[core] = 1'b1;
            else if (clear_seen[core] && addr != 10'd512)
              tb_error("a state write other than the control word followed the clear's PC write");
            else if (!clear_seen[core] && addr == restored[core])
              restored[core] = restored[core] + 1;
            else if (!clear_seen[core]) tb_error("a restore word was written out of order");
            if (held[core] && addr == held_addr[core]) held[core] = 1'b0;
          end
        end
        @(negedge clk);
      end
    join
    $sformat(text, "restore stopped after %0d words in the primary and %0d in the checker",
             restored[0], restored[1]);
    note(text);
    if (restored[0] != restored[1]) tb_error("the two cores got different numbers of restore words");
    if (restored[0] >= words) tb_error("the restore finished before the fault, so nothing was stopped");
    if (!clear_seen[0] || !clear_seen[1]) tb_error("the clear's PC write was not seen on both cores");
    if (clear_cycle - b_cycle != 64'd4) tb_error("the clear was not placed in cycle b + 4");

    // Check the restart against the boot addresses and the control words
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_CNT_ROLLBACK), 32'd1, 32'hFFFF_FFFF);
    run_cycles(400);
    if (core_slot[0].core.control_word != 64'd0 || core_slot[1].core.control_word != 64'd0)
      tb_error("a control word is not 0 after the clear");
    if (log_word0[0] != `FAULTPATH_PBOOT) tb_error("the primary's last PC write is not PBOOT");
    if (log_word0[1] != `FAULTPATH_BOOT) tb_error("the checker's last PC write is not BOOT");
    if (!log_pc_seen[0] || log_first_pc[0] != `FAULTPATH_PBOOT)
      tb_error("the primary did not restart at PBOOT");
    if (!log_pc_seen[1] || log_first_pc[1] != `FAULTPATH_BOOT)
      tb_error("the checker did not restart at BOOT");
    log_watch_pc = 1'b0;
    expect_no_fault(0);
  end
endtask

// FAULT_CLEAR whose access phase falls two, three and four cycles after a write error
// response in fault mode, which raises its fault two cycles after the response
task automatic test_fault_clear_same_cycle;
  integer attempt;
  integer delay;
  integer held_lines;
  reg [31:0] data;
  reg [8*128-1:0] text;
  begin
    setup_boot(0);
    log_set_boot(0, `FAULTPATH_PBOOT, `FAULTPATH_BOOT);
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h0814_1414);
    enter_lock(0, 2, 64, 1024);
    run_cycles(3000);
    note("the fabric stops taking writes, then the pair leaves lock and the gate times out");
    pair_slot[0].mem.write_stall = 1'b1;
    exit_lock(0);
    held_lines = pair_slot[0].ref_model.ln_commit - pair_slot[0].ref_model.ln_head;
    $sformat(text, "%0d committed lines left in the gate", held_lines);
    note(text);
    if (held_lines < 4) tb_error("too few committed lines were left in the gate for three errors");
    wait_fault(5000);
    log_expect_fault(0, `CPO_CAUSE_TMO_GATE, `CPO_PH_SPLIT, 32'h0000_001F, 1);

    for (attempt = 0; attempt < 3; attempt = attempt + 1) begin
      delay = attempt + 2;
      fabric_error_at(0, 0);
      pair_slot[0].mem.write_stall = 1'b0;
      faultpath_wait_b_error(20000);
      pair_slot[0].mem.write_stall = 1'b1;
      repeat (delay - 2) @(negedge clk);
      $sformat(text, "write error response, FAULT_CLEAR access phase %0d cycles later", delay);
      note(text);
      if (delay < 4) begin
        apb_command(1'b1, pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1, 4'hF, `TB_APB_REFUSED, 1'b0,
                    32'd0, 32'd0);
        repeat (4) @(posedge clk);
        if (fault_o !== `CPO_FAULT_FATAL) tb_error("fault_o left 2'b10 after a refused clear");
        log_expect_fault(0, `CPO_CAUSE_TMO_GATE, `CPO_PH_SPLIT, 32'h0000_001F, attempt + 2);
        reg_expect(pair_reg(0, `CPO_REG_CNT_REFUSED), 32'd0, 32'hFFFF_FFFF);
      end else begin
        reg_write(pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1);
        repeat (2) @(posedge clk);
        if (fault_ok_cycle != apb_cycle + 64'd1)
          tb_error("fault_o did not return to 2'b01 in the cycle after the clear");
        pair_slot[0].mem.write_stall = 1'b0;
        wait_mode(0, `CPO_MODE_SPLIT, 100000);
        reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
        reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
        reg_expect(pair_reg(0, `CPO_REG_STATUS), 32'd0, 32'hFFFF_FFFF);
      end
    end
    reg_read(pair_reg(0, `CPO_REG_CNT_EXIT), data);
    if (data != 32'd1) tb_error("CNT_EXIT changed across the fault and the clears");
    run_cycles(2000);
    expect_no_fault(0);
  end
endtask

`undef FAULTPATH_PBOOT
`undef FAULTPATH_BOOT

// Run the test named by test_name if it belongs here
task automatic run_faultpath_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "fault_restore_clear": test_fault_restore_clear();
      "fault_clear_same_cycle": test_fault_clear_same_cycle();
      default: found = 1'b0;
    endcase
  end
endtask
