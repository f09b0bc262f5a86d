// Boot-address take while a transfer runs, included in tb_tests.svh

`define BOOTBUSY_BOOT_A (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h5C0)
`define BOOTBUSY_PBOOT_A (`TB_CODE_BASE + 64'h340)
`define BOOTBUSY_BOOT_B (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h1A0)
`define BOOTBUSY_PBOOT_B (`TB_CODE_BASE + 64'h2C0)
`define BOOTBUSY_BOOT_C (`TB_CODE_BASE + `TB_CODE_STRIDE + 64'h7E0)
`define BOOTBUSY_PBOOT_C (`TB_CODE_BASE + 64'h0E0)

// Poll STATUS until pair 0's phase leaves the given one
task automatic bootbusy_wait_phase_left(input [4:0] phase, input integer limit);
  reg [31:0] status;
  reg [63:0] start;
  begin
    start = cycle;
    reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    while (status[8:4] == phase) begin
      if (cycle - start > limit) fail("pair 0 stayed in its phase too long");
      reg_read(pair_reg(0, `CPO_REG_STATUS), status);
    end
  end
endtask

// An exit whose checker PC write is held by a stalled state port, a state timeout in the exit,
// then FAULT_CLEAR while that write still waits. BOOT and PBOOT get new values after the exit
// starts and again after the clear starts, and each transfer must write the pair taken at its
// own start.
task automatic test_boot_take_busy;
  integer pc_writes[0:1];
  reg [63:0] pc_data[0:1][0:3];
  reg [63:0] held_data;
  reg held_seen;
  reg held_changed;
  reg stalled;
  reg watching;
  reg [63:0] stall_cycle;
  reg [63:0] clear_cycle;
  reg [63:0] release_cycle_st;
  reg [31:0] data;
  reg [8*128-1:0] text;
  integer core;
  integer index;
  begin
    setup_boot(0);
    log_set_boot(0, `BOOTBUSY_PBOOT_A, `BOOTBUSY_BOOT_A);
    // Set the state class to 2^10 cycles, drain, flush and gate to 2^16
    reg_write(pair_reg(0, `CPO_REG_TIMEOUT), 32'h100A_1010);
    // Run both cores without stores, so the exit's committed epoch holds no line
    core_program(0, 10'd110, 10'd40, 10'd0, 10'd0, 10'd0, 10'd0);
    core_program(1, 10'd110, 10'd40, 10'd0, 10'd0, 10'd0, 10'd0);
    enter_lock(0, 2, 64, 65536);
    run_cycles(1500);

    pc_writes[0] = 0;
    pc_writes[1] = 0;
    held_seen = 1'b0;
    held_changed = 1'b0;
    stalled = 1'b0;
    watching = 1'b1;
    stall_cycle = 64'd0;
    clear_cycle = 64'd0;
    release_cycle_st = 64'd0;
    fork
      // Stall the checker's port at the exit's PC write, and watch the held data
      while (watching) begin
        @(negedge clk);
        if (!stalled && core_st_valid[1] && core_st_write[1] && core_st_addr[19:10] == 10'd0) begin
          core_slot[1].core.st_stall = 1'b1;
          stalled = 1'b1;
          stall_cycle = cycle;
          held_seen = 1'b1;
          held_data = core_st_wdata[127:64];
        end
        if (held_seen && core_slot[1].core.st_stall && core_st_valid[1] &&
            core_st_wdata[127:64] != held_data)
          held_changed = 1'b1;
      end
      // Record every PC write that pair 0's cores take, sampled at the clock edge
      while (watching) begin
        @(posedge clk);
        for (core = 0; core < 2; core = core + 1)
          if (core_st_valid[core] && core_st_ready[core] && core_st_write[core] &&
              core_st_addr[core*10+:10] == 10'd0) begin
            if (pc_writes[core] < 4) pc_data[core][pc_writes[core]] = core_st_wdata[core*64+:64];
            pc_writes[core] = pc_writes[core] + 1;
          end
      end
      begin
        // Hold the checker's drain so the exit waits in its drain while BOOT and PBOOT change
        core_hang(1, 1'b1, 1'b0);
        note("exit requested with BOOT A and PBOOT A, the checker's drain held");
        request_mode(0, `CPO_MODE_SPLIT);
        bootbusy_wait_phase_left(`CPO_PH_LOCK, 20000);
        reg_read(pair_reg(0, `CPO_REG_STATUS), data);
        $sformat(text, "exit started, STATUS 0x%08h; writing BOOT B and PBOOT B", data);
        note(text);
        if (data[8:4] != `CPO_PH_CK_DRAIN) tb_error("the exit did not wait in its drain");
        log_set_boot(0, `BOOTBUSY_PBOOT_B, `BOOTBUSY_BOOT_B);
        core_hang(1, 1'b0, 1'b0);

        // The exit's checker PC write is held, so its state phase times out
        wait_fault(5000);
        if (!stalled) fail("the exit wrote no checker PC before the fault");
        $sformat(text, "checker PC write held from cycle %0d, fault_o rose in cycle %0d",
                 stall_cycle, fault_cycle);
        note(text);
        log_expect_fault(0, `CPO_CAUSE_TMO_STATE, `CPO_PH_EX_WRITE, 32'h0000_001F, 1);

        // Clear while the exit's PC write still waits, then change BOOT and PBOOT again
        if (!(core_st_valid[1] && !core_st_ready[1] && pc_writes[1] == 0))
          tb_error("the exit's PC write no longer waits when the clear is written");
        reg_write(pair_reg(0, `CPO_REG_FAULT_CLEAR), 32'd1);
        clear_cycle = apb_cycle;
        @(negedge clk);
        if (!(core_st_valid[1] && pc_writes[1] == 0))
          tb_error("the exit's PC write did not wait through the clear's start");
        $sformat(text, "FAULT_CLEAR taken in cycle %0d, exit's PC write held; BOOT C, PBOOT C next",
                 clear_cycle);
        note(text);
        log_set_boot(0, `BOOTBUSY_PBOOT_C, `BOOTBUSY_BOOT_C);
        log_word0[0] = 64'hFFFF_FFFF_FFFF_FFFF;
        log_word0[1] = 64'hFFFF_FFFF_FFFF_FFFF;
        log_pc_seen = 4'd0;
        log_watch_pc = 1'b1;

        // Release the port well inside the clear's own state timeout
        run_cycles(40);
        @(negedge clk);
        core_slot[1].core.st_stall = 1'b0;
        release_cycle_st = cycle;
        note("checker state port released");
        wait_mode(0, `CPO_MODE_SPLIT, 100000);
        in_lock[0] = 1'b0;
        run_cycles(400);
        watching = 1'b0;
      end
    join

    // Check each transfer's PC writes against the addresses taken at its start
    for (core = 0; core < 2; core = core + 1)
      for (index = 0; index < pc_writes[core] && index < 4; index = index + 1) begin
        $sformat(text, "core%0d PC write %0d: 0x%016h", core, index, pc_data[core][index]);
        note(text);
      end
    if (held_changed) tb_error("the held PC write changed its data while it waited");
    if (held_data != `BOOTBUSY_BOOT_A)
      tb_error("the exit presented a checker PC other than BOOT A");
    if (pc_writes[1] != 2)
      tb_error("the checker did not get exactly two PC writes, the exit's and the clear's");
    else begin
      if (pc_data[1][0] != `BOOTBUSY_BOOT_A)
        tb_error("the exit wrote a checker PC other than BOOT taken at the exit's start");
      if (pc_data[1][1] != `BOOTBUSY_BOOT_B)
        tb_error("the clear wrote a checker PC other than BOOT taken at the clear's start");
    end
    if (pc_writes[0] != 1) tb_error("the primary did not get exactly one PC write, the clear's");
    else if (pc_data[0][0] != `BOOTBUSY_PBOOT_B)
      tb_error("the clear wrote a primary PC other than PBOOT taken at the clear's start");
    if (!log_pc_seen[0] || log_first_pc[0] != `BOOTBUSY_PBOOT_B)
      tb_error("the primary did not restart at PBOOT B");
    if (!log_pc_seen[1] || log_first_pc[1] != `BOOTBUSY_BOOT_B)
      tb_error("the checker did not restart at BOOT B");
    log_watch_pc = 1'b0;
    if (core_slot[0].core.control_word != 64'd0 || core_slot[1].core.control_word != 64'd0)
      tb_error("a control word is not 0 after the clear");
    reg_expect(pair_reg(0, `CPO_REG_FAULT_CAUSE), 32'd0, 32'hFFFF_FFFF);
    reg_expect(pair_reg(0, `CPO_REG_FAULT_COUNT), 32'd0, 32'hFFFF_FFFF);
    expect_no_fault(0);

    // Check that BOOT C, written while the clear ran, applies from the next exit
    note("entering and leaving lock again, the exit must use BOOT C");
    enter_lock(0, 2, 64, 65536);
    run_cycles(1000);
    exit_lock(0);
    $sformat(text, "checker's last PC write 0x%016h", log_word0[1]);
    note(text);
    if (log_word0[1] != `BOOTBUSY_BOOT_C) tb_error("the next exit did not write BOOT C");
    run_cycles(500);
    expect_no_fault(0);
  end
endtask

`undef BOOTBUSY_BOOT_A
`undef BOOTBUSY_PBOOT_A
`undef BOOTBUSY_BOOT_B
`undef BOOTBUSY_PBOOT_B
`undef BOOTBUSY_BOOT_C
`undef BOOTBUSY_PBOOT_C

// Run the test named by test_name if it belongs here
task automatic run_bootbusy_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      "boot_take_busy": test_boot_take_busy();
      default: found = 1'b0;
    endcase
  end
endtask
