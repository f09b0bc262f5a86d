// Register tests

localparam [31:0] CAPTURE_RESET = 32'h0001_0201;
localparam [31:0] TIMEOUT_RESET = 32'h0000_1010;

// Hold reset, then read a register in a transfer whose setup phase is in cycle 0
task automatic reset_with_read(input [11:0] address, input [31:0] value);
  begin
    @(negedge clk);
    rst_n = 1'b0;
    mon_active = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    s_apb_psel = 1'b1;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = address;
    s_apb_pstrb = 4'h0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    if (cycle != 64'd1 || s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 || s_apb_prdata !== value)
    begin
      $display("[%0d] first transfer after reset: PREADY %b PSLVERR %b PRDATA %h, expected %h",
               cycle, s_apb_pready, s_apb_pslverr, s_apb_prdata, value);
      tb_error("a transfer set up in cycle 0 did not complete in cycle 1");
    end
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    test_count = 32'd0;
    note("a read in the first cycle after reset completed");
  end
endtask

task automatic expect_reset_values;
  begin
    apb_expect(`CPO_BIST_REG_ID, `CPO_BIST_ID_VALUE, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_VERSION, `CPO_BIST_VERSION_VALUE, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_CTRL, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_STATUS, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_IRQ_STATUS, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_CORE, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_MODE, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_CAPTURE, CAPTURE_RESET, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_INIT, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_LENGTH, 32'd16, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_PATTERNS, 32'd1, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_SEED_LO, 32'd1, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_SEED_HI, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_MASK_LO, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_MASK_HI, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_BASE_LO, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_BASE_HI, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_EXPECT_LO, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_EXPECT_HI, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_TIMEOUT, TIMEOUT_RESET, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_PATTERNS_DONE, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_FAIL_CHAIN, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_SIG_LO, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_SIG_HI, 32'd0, 32'hFFFF_FFFF);
    apb_expect(`CPO_BIST_REG_TEST_COUNT, 32'd0, 32'hFFFF_FFFF);
    if (irq_o !== 1'b0 || fault_o !== `CPO_BIST_FAULT_OK) tb_error("irq_o or fault_o not at reset value");
  end
endtask

// A refused write leaves the register as it was
task automatic refuse(input [11:0] address, input [31:0] value, input [31:0] kept);
  begin
    apb_write_refused(address, value, 4'hF);
    apb_expect(address, kept, 32'hFFFF_FFFF);
  end
endtask

task automatic accept(input [11:0] address, input [31:0] value);
  begin
    apb_write(address, value);
    apb_expect(address, value, 32'hFFFF_FFFF);
  end
endtask

task automatic test_reset_values;
  begin
    reset_with_read(`CPO_BIST_REG_ID, `CPO_BIST_ID_VALUE);
    note("every register at its reset value");
    expect_reset_values;
  end
endtask

task automatic test_register_access;
  integer index;
  reg [11:0] address;
  begin
    svc(SVC_BOOT, 0);
    note("settings take legal values and read them back");
    for (index = 0; index < 4; index = index + 1) begin
      s_core = next_random();
      s_mode = next_random() % 3;
      s_chain_first = next_random();
      s_pulses = 1 + next_random() % 2;
      s_settle = 2 + next_random() % 14;
      s_divider = 1 + next_random() % 16;
      s_init = next_random();
      s_length = 16 + next_random() % 65521;
      s_patterns = 1 + next_random() % 25'h100_0000;
      s_seed = next_random();
      s_mask = next_random();
      s_base = {next_random() >> 28, 4'd0};
      s_expect = next_random();
      s_offline_log = 8 + next_random() % 13;
      s_fetch_log = 8 + next_random() % 13;
      svc(SVC_PROGRAM, 0);
      svc(SVC_READBACK, 0);
    end

    note("read-only registers refuse writes");
    refuse(`CPO_BIST_REG_ID, 32'h0, `CPO_BIST_ID_VALUE);
    refuse(`CPO_BIST_REG_VERSION, 32'h0, `CPO_BIST_VERSION_VALUE);
    refuse(`CPO_BIST_REG_STATUS, 32'hFFFF_FFFF, 32'd0);
    refuse(`CPO_BIST_REG_PATTERNS_DONE, 32'h1, 32'd0);
    refuse(`CPO_BIST_REG_FAIL_CHAIN, 32'h1, 32'd0);
    refuse(`CPO_BIST_REG_SIG_LO, 32'h1, 32'd0);
    refuse(`CPO_BIST_REG_SIG_HI, 32'h1, 32'd0);
    refuse(`CPO_BIST_REG_TEST_COUNT, 32'h1, 32'd0);

    note("unmapped addresses answer with PSLVERR and read 0");
    for (index = 0; index < 8; index = index + 1) begin
      case (index)
        0: address = 12'h018;
        1: address = 12'h01C;
        2: address = 12'h05C;
        3: address = 12'h074;
        4: address = 12'h078;
        5: address = 12'h100;
        6: address = 12'h800;
        default: address = 12'hFFC;
      endcase
      apb_access(1'b0, address, 32'd0, 4'h0);
      if (apb_err !== 1'b1 || apb_rdata !== 32'd0) tb_error("an unmapped read did not fail with 0");
      apb_access(1'b1, address, 32'hFFFF_FFFF, 4'hF);
      if (apb_err !== 1'b1) tb_error("an unmapped write did not fail");
    end

    note("partial strobes are refused");
    apb_write(`CPO_BIST_REG_SEED_LO, 32'h1234_5678);
    apb_write_refused(`CPO_BIST_REG_SEED_LO, 32'hFFFF_FFFF, 4'h1);
    apb_write_refused(`CPO_BIST_REG_SEED_LO, 32'hFFFF_FFFF, 4'h7);
    apb_write_refused(`CPO_BIST_REG_SEED_LO, 32'hFFFF_FFFF, 4'h0);
    apb_expect(`CPO_BIST_REG_SEED_LO, 32'h1234_5678, 32'hFFFF_FFFF);
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd1, 4'h3);
    wait_cycles(6);
    if (offline_req !== 4'd0) tb_error("a start with partial strobes was taken");

    note("writes with a bit set outside the fields are refused");
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'h4, 4'hF);
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'h8000_0001, 4'hF);
    apb_write_refused(`CPO_BIST_REG_IRQ_STATUS, 32'h2, 4'hF);
    apb_write_refused(`CPO_BIST_REG_IRQ_STATUS, 32'h8000_0001, 4'hF);
    apb_write_refused(`CPO_BIST_REG_FAULT_STATUS, 32'h3, 4'hF);
    wait_cycles(6);
    if (offline_req !== 4'd0) tb_error("a start with a reserved bit set was taken");

    note("writing 0 to IRQ_STATUS and FAULT_STATUS has no effect");
    apb_write(`CPO_BIST_REG_IRQ_STATUS, 32'd0);
    apb_write(`CPO_BIST_REG_FAULT_STATUS, 32'd0);
    apb_expect(`CPO_BIST_REG_STATUS, 32'd0, 32'hFFFF_FFFF);
  end
endtask

// Every field at both ends of its range and one step outside it
task automatic test_range_settings;
  begin
    svc(SVC_BOOT, 0);
    note("CORE and MODE");
    accept(`CPO_BIST_REG_CORE, 32'd3);
    refuse(`CPO_BIST_REG_CORE, 32'd4, 32'd3);
    accept(`CPO_BIST_REG_CORE, 32'd0);
    accept(`CPO_BIST_REG_MODE, 32'h12);
    refuse(`CPO_BIST_REG_MODE, 32'h3, 32'h12);
    refuse(`CPO_BIST_REG_MODE, 32'h8, 32'h12);
    refuse(`CPO_BIST_REG_MODE, 32'h20, 32'h12);
    accept(`CPO_BIST_REG_MODE, 32'h0);

    note("CAPTURE: pulses 1 to 2, settle 2 to 15, divider 1 to 16");
    accept(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd16, 4'd0, 4'd15, 6'd0, 2'd2});
    accept(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd1, 4'd0, 4'd2, 6'd0, 2'd1});
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd1, 4'd0, 4'd2, 6'd0, 2'd0}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd1, 4'd0, 4'd2, 6'd0, 2'd3}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd1, 4'd0, 4'd1, 6'd0, 2'd1}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd1, 4'd0, 4'd0, 6'd0, 2'd1}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd0, 4'd0, 4'd2, 6'd0, 2'd1}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd17, 4'd0, 4'd2, 6'd0, 2'd1}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, {11'd0, 5'd31, 4'd0, 4'd2, 6'd0, 2'd1}, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, CAPTURE_RESET | 32'h0000_0004, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, CAPTURE_RESET | 32'h0000_1000, CAPTURE_RESET);
    refuse(`CPO_BIST_REG_CAPTURE, CAPTURE_RESET | 32'h0020_0000, CAPTURE_RESET);

    note("INIT 0 to 15");
    accept(`CPO_BIST_REG_INIT, 32'd15);
    refuse(`CPO_BIST_REG_INIT, 32'd16, 32'd15);
    accept(`CPO_BIST_REG_INIT, 32'd0);

    note("LENGTH 16 to 65536");
    accept(`CPO_BIST_REG_LENGTH, 32'd65536);
    accept(`CPO_BIST_REG_LENGTH, 32'd16);
    refuse(`CPO_BIST_REG_LENGTH, 32'd15, 32'd16);
    refuse(`CPO_BIST_REG_LENGTH, 32'd0, 32'd16);
    refuse(`CPO_BIST_REG_LENGTH, 32'd65537, 32'd16);
    refuse(`CPO_BIST_REG_LENGTH, 32'h1_FFFF, 32'd16);
    refuse(`CPO_BIST_REG_LENGTH, 32'h2_0010, 32'd16);

    note("PATTERNS 1 to 2^24");
    accept(`CPO_BIST_REG_PATTERNS, 32'h100_0000);
    accept(`CPO_BIST_REG_PATTERNS, 32'd1);
    refuse(`CPO_BIST_REG_PATTERNS, 32'd0, 32'd1);
    refuse(`CPO_BIST_REG_PATTERNS, 32'h100_0001, 32'd1);
    refuse(`CPO_BIST_REG_PATTERNS, 32'h200_0001, 32'd1);

    note("BASE aligned to 16 bytes, 40 bits");
    accept(`CPO_BIST_REG_BASE_LO, 32'hFFFF_FFF0);
    refuse(`CPO_BIST_REG_BASE_LO, 32'hFFFF_FFF8, 32'hFFFF_FFF0);
    refuse(`CPO_BIST_REG_BASE_LO, 32'h0000_0001, 32'hFFFF_FFF0);
    accept(`CPO_BIST_REG_BASE_HI, 32'hFF);
    refuse(`CPO_BIST_REG_BASE_HI, 32'h100, 32'hFF);

    note("TIMEOUT 8 to 20 in each field");
    accept(`CPO_BIST_REG_TIMEOUT, 32'h0000_0808);
    accept(`CPO_BIST_REG_TIMEOUT, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0000_1407, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0000_1415, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0000_0714, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0000_1514, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0000_1434, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0001_1414, 32'h0000_1414);
    refuse(`CPO_BIST_REG_TIMEOUT, 32'h0000_1F1F, 32'h0000_1414);

    note("SEED 0 is refused at START in PRPG mode");
    s_seed = 64'd0;
    s_mode = `CPO_BIST_MODE_PRPG;
    svc(SVC_PROGRAM, 0);
    apb_write_refused(`CPO_BIST_REG_CTRL, 32'd1, 4'hF);
    wait_cycles(8);
    if (offline_req !== 4'd0) tb_error("a start with seed 0 in PRPG mode was taken");
    expect_status(`CPO_BIST_RES_NONE, 1'b0, 1'b0);
    note("SEED 0 is legal in deterministic mode");
    s_mode = `CPO_BIST_MODE_DET;
    svc(SVC_RUN, `CPO_BIST_RES_PASS);
    note("the longest legal settings start and can be aborted");
    s_length = 17'd65536;
    s_patterns = 25'h100_0000;
    s_mode = `CPO_BIST_MODE_PRPG;
    s_seed = 64'hFFFF_FFFF_FFFF_FFFF;
    s_offline_log = 5'd20;
    s_fetch_log = 5'd20;
    s_divider = 5'd16;
    s_settle = 4'd15;
    s_pulses = 2'd2;
    s_chain_first = 1'b0;
    svc(SVC_PROGRAM, 0);
    want_result = `CPO_BIST_RES_ABORTED;
    want_pending = 1'b0;
    want_entered = 1'b1;
    want_complete = 1'b0;
    svc(SVC_START, 0);
    wait (mon_segment == SEG_LOAD && mon_seg_strobes > 3);
    apb_write(`CPO_BIST_REG_CTRL, 32'd2);
    svc(SVC_FINISH, 0);
  end
endtask

task automatic run_regs_test(output found);
  begin
    found = 1'b1;
    if (test_name == "reset_values") test_reset_values;
    else if (test_name == "register_access") test_register_access;
    else if (test_name == "range_settings") test_range_settings;
    else if (test_name == "header_check") test_header_check;
    else found = 1'b0;
  end
endtask

// Value that the specification gives each name of the register header
function automatic [32:0] spec_define(input [8*48-1:0] name);
  reg [31:0] value;
  reg known;
  begin
    known = 1'b1;
    value = 32'd0;
    // Identity and shape
    if (name == "CPO_BIST_ID_VALUE") value = `CPO_BIST_ID_VALUE;
    else if (name == "CPO_BIST_VERSION_VALUE") value = `CPO_BIST_VERSION_VALUE;
    else if (name == "CPO_BIST_APB_SPAN") value = 32'h1000;
    else if (name == "CPO_BIST_CORES") value = 4;
    else if (name == "CPO_BIST_CHAINS") value = 64;
    else if (name == "CPO_BIST_PIPE") value = 2;
    // Offsets
    else if (name == "CPO_BIST_REG_ID") value = 32'h000;
    else if (name == "CPO_BIST_REG_VERSION") value = 32'h004;
    else if (name == "CPO_BIST_REG_CTRL") value = 32'h008;
    else if (name == "CPO_BIST_REG_STATUS") value = 32'h00C;
    else if (name == "CPO_BIST_REG_IRQ_STATUS") value = 32'h010;
    else if (name == "CPO_BIST_REG_FAULT_STATUS") value = 32'h014;
    else if (name == "CPO_BIST_REG_CORE") value = 32'h020;
    else if (name == "CPO_BIST_REG_MODE") value = 32'h024;
    else if (name == "CPO_BIST_REG_CAPTURE") value = 32'h028;
    else if (name == "CPO_BIST_REG_INIT") value = 32'h02C;
    else if (name == "CPO_BIST_REG_LENGTH") value = 32'h030;
    else if (name == "CPO_BIST_REG_PATTERNS") value = 32'h034;
    else if (name == "CPO_BIST_REG_SEED_LO") value = 32'h038;
    else if (name == "CPO_BIST_REG_SEED_HI") value = 32'h03C;
    else if (name == "CPO_BIST_REG_CHAIN_MASK_LO") value = 32'h040;
    else if (name == "CPO_BIST_REG_CHAIN_MASK_HI") value = 32'h044;
    else if (name == "CPO_BIST_REG_BASE_LO") value = 32'h048;
    else if (name == "CPO_BIST_REG_BASE_HI") value = 32'h04C;
    else if (name == "CPO_BIST_REG_EXPECT_LO") value = 32'h050;
    else if (name == "CPO_BIST_REG_EXPECT_HI") value = 32'h054;
    else if (name == "CPO_BIST_REG_TIMEOUT") value = 32'h058;
    else if (name == "CPO_BIST_REG_PATTERNS_DONE") value = 32'h060;
    else if (name == "CPO_BIST_REG_FAIL_CHAIN") value = 32'h064;
    else if (name == "CPO_BIST_REG_SIGNATURE_LO") value = 32'h068;
    else if (name == "CPO_BIST_REG_SIGNATURE_HI") value = 32'h06C;
    else if (name == "CPO_BIST_REG_TEST_COUNT") value = 32'h070;
    // Control and status fields
    else if (name == "CPO_BIST_CTRL_START_SHIFT") value = 0;
    else if (name == "CPO_BIST_CTRL_START_MASK") value = 32'h1;
    else if (name == "CPO_BIST_CTRL_ABORT_SHIFT") value = 1;
    else if (name == "CPO_BIST_CTRL_ABORT_MASK") value = 32'h2;
    else if (name == "CPO_BIST_STATUS_BUSY_SHIFT") value = 0;
    else if (name == "CPO_BIST_STATUS_BUSY_MASK") value = 32'h1;
    else if (name == "CPO_BIST_STATUS_PENDING_SHIFT") value = 1;
    else if (name == "CPO_BIST_STATUS_PENDING_MASK") value = 32'h2;
    else if (name == "CPO_BIST_STATUS_STEP_SHIFT") value = 4;
    else if (name == "CPO_BIST_STATUS_STEP_MASK") value = 32'hF0;
    else if (name == "CPO_BIST_STATUS_RESULT_SHIFT") value = 8;
    else if (name == "CPO_BIST_STATUS_RESULT_MASK") value = 32'hF00;
    else if (name == "CPO_BIST_IRQ_STATUS_DONE_SHIFT") value = 0;
    else if (name == "CPO_BIST_IRQ_STATUS_DONE_MASK") value = 32'h1;
    else if (name == "CPO_BIST_FAULT_STATUS_FAULT_SHIFT") value = 0;
    else if (name == "CPO_BIST_FAULT_STATUS_FAULT_MASK") value = 32'h1;
    // Setting fields
    else if (name == "CPO_BIST_CORE_SHIFT") value = 0;
    else if (name == "CPO_BIST_CORE_MASK") value = 32'h3;
    else if (name == "CPO_BIST_MODE_MODE_SHIFT") value = 0;
    else if (name == "CPO_BIST_MODE_MODE_MASK") value = 32'h3;
    else if (name == "CPO_BIST_MODE_CHAIN_FIRST_SHIFT") value = 4;
    else if (name == "CPO_BIST_MODE_CHAIN_FIRST_MASK") value = 32'h10;
    else if (name == "CPO_BIST_CAPTURE_PULSES_SHIFT") value = 0;
    else if (name == "CPO_BIST_CAPTURE_PULSES_MASK") value = 32'h3;
    else if (name == "CPO_BIST_CAPTURE_SETTLE_SHIFT") value = 8;
    else if (name == "CPO_BIST_CAPTURE_SETTLE_MASK") value = 32'hF00;
    else if (name == "CPO_BIST_CAPTURE_DIVIDER_SHIFT") value = 16;
    else if (name == "CPO_BIST_CAPTURE_DIVIDER_MASK") value = 32'h1F_0000;
    else if (name == "CPO_BIST_INIT_SHIFT") value = 0;
    else if (name == "CPO_BIST_INIT_MASK") value = 32'hF;
    else if (name == "CPO_BIST_LENGTH_SHIFT") value = 0;
    else if (name == "CPO_BIST_LENGTH_MASK") value = 32'h1_FFFF;
    else if (name == "CPO_BIST_PATTERNS_SHIFT") value = 0;
    else if (name == "CPO_BIST_PATTERNS_MASK") value = 32'h1FF_FFFF;
    else if (name == "CPO_BIST_BASE_LO_SHIFT") value = 4;
    else if (name == "CPO_BIST_BASE_LO_MASK") value = 32'hFFFF_FFF0;
    else if (name == "CPO_BIST_BASE_HI_SHIFT") value = 0;
    else if (name == "CPO_BIST_BASE_HI_MASK") value = 32'hFF;
    else if (name == "CPO_BIST_TIMEOUT_OFFLINE_SHIFT") value = 0;
    else if (name == "CPO_BIST_TIMEOUT_OFFLINE_MASK") value = 32'h1F;
    else if (name == "CPO_BIST_TIMEOUT_FETCH_SHIFT") value = 8;
    else if (name == "CPO_BIST_TIMEOUT_FETCH_MASK") value = 32'h1F00;
    else if (name == "CPO_BIST_PATTERNS_DONE_SHIFT") value = 0;
    else if (name == "CPO_BIST_PATTERNS_DONE_MASK") value = 32'h1FF_FFFF;
    else if (name == "CPO_BIST_FAIL_CHAIN_FIRST_SHIFT") value = 0;
    else if (name == "CPO_BIST_FAIL_CHAIN_FIRST_MASK") value = 32'h3F;
    else if (name == "CPO_BIST_FAIL_CHAIN_COUNT_SHIFT") value = 8;
    else if (name == "CPO_BIST_FAIL_CHAIN_COUNT_MASK") value = 32'h7F00;
    // Ranges
    else if (name == "CPO_BIST_PULSES_MIN") value = 1;
    else if (name == "CPO_BIST_PULSES_MAX") value = 2;
    else if (name == "CPO_BIST_SETTLE_MIN") value = 2;
    else if (name == "CPO_BIST_SETTLE_MAX") value = 15;
    else if (name == "CPO_BIST_DIVIDER_MIN") value = 1;
    else if (name == "CPO_BIST_DIVIDER_MAX") value = 16;
    else if (name == "CPO_BIST_INIT_MIN") value = 0;
    else if (name == "CPO_BIST_INIT_MAX") value = 15;
    else if (name == "CPO_BIST_LENGTH_MIN") value = 16;
    else if (name == "CPO_BIST_LENGTH_MAX") value = 65536;
    else if (name == "CPO_BIST_PATTERNS_MIN") value = 1;
    else if (name == "CPO_BIST_PATTERNS_MAX") value = 32'h100_0000;
    else if (name == "CPO_BIST_TIMEOUT_LOG_MIN") value = 8;
    else if (name == "CPO_BIST_TIMEOUT_LOG_MAX") value = 20;
    // Reset values
    else if (name == "CPO_BIST_STATUS_RESET") value = 0;
    else if (name == "CPO_BIST_CORE_RESET") value = 0;
    else if (name == "CPO_BIST_MODE_RESET") value = 0;
    else if (name == "CPO_BIST_CAPTURE_RESET") value = CAPTURE_RESET;
    else if (name == "CPO_BIST_INIT_RESET") value = 0;
    else if (name == "CPO_BIST_LENGTH_RESET") value = 16;
    else if (name == "CPO_BIST_PATTERNS_RESET") value = 1;
    else if (name == "CPO_BIST_SEED_LO_RESET") value = 1;
    else if (name == "CPO_BIST_SEED_HI_RESET") value = 0;
    else if (name == "CPO_BIST_CHAIN_MASK_RESET") value = 0;
    else if (name == "CPO_BIST_BASE_RESET") value = 0;
    else if (name == "CPO_BIST_EXPECT_RESET") value = 0;
    else if (name == "CPO_BIST_TIMEOUT_RESET") value = TIMEOUT_RESET;
    // Modes, steps, results and fault codes
    else if (name == "CPO_BIST_MODE_PRPG") value = 0;
    else if (name == "CPO_BIST_MODE_DETERMINISTIC") value = 1;
    else if (name == "CPO_BIST_MODE_CHAIN") value = 2;
    else if (name == "CPO_BIST_STEP_IDLE") value = 0;
    else if (name == "CPO_BIST_STEP_OFFLINE") value = 1;
    else if (name == "CPO_BIST_STEP_ENTER") value = 2;
    else if (name == "CPO_BIST_STEP_CHAIN") value = 3;
    else if (name == "CPO_BIST_STEP_LOAD") value = 4;
    else if (name == "CPO_BIST_STEP_CAPTURE") value = 5;
    else if (name == "CPO_BIST_STEP_UNLOAD") value = 6;
    else if (name == "CPO_BIST_STEP_COMPARE") value = 7;
    else if (name == "CPO_BIST_STEP_EXIT") value = 8;
    else if (name == "CPO_BIST_STEP_ONLINE") value = 9;
    else if (name == "CPO_BIST_STEP_DRAIN") value = 10;
    else if (name == "CPO_BIST_RESULT_NONE") value = 0;
    else if (name == "CPO_BIST_RESULT_PASS") value = 1;
    else if (name == "CPO_BIST_RESULT_SIG_FAIL") value = 2;
    else if (name == "CPO_BIST_RESULT_CHAIN_FAIL") value = 3;
    else if (name == "CPO_BIST_RESULT_DENIED") value = 4;
    else if (name == "CPO_BIST_RESULT_OFFLINE_TIMEOUT") value = 5;
    else if (name == "CPO_BIST_RESULT_FETCH_ERROR") value = 6;
    else if (name == "CPO_BIST_RESULT_FETCH_TIMEOUT") value = 7;
    else if (name == "CPO_BIST_RESULT_ABORTED") value = 8;
    else if (name == "CPO_BIST_FAULT_RAILS_OK") value = `CPO_BIST_FAULT_OK;
    else if (name == "CPO_BIST_FAULT_RAILS_RAISED") value = `CPO_BIST_FAULT_RAISED;
    else known = 1'b0;
    spec_define = {known, value};
  end
endfunction

// Check every definition of the C register header against the specification, and every
// register offset in it against the block
task automatic test_header_check;
  integer file;
  integer status;
  integer defines;
  integer registers;
  reg [8*160-1:0] line;
  reg [8*48-1:0] name;
  reg [8*48-1:0] text;
  reg [31:0] value;
  reg [32:0] wanted;
  begin
    svc(SVC_BOOT, 0);
    file = $fopen("sw/include/cpo_bist_regs.h", "r");
    if (file == 0) fail("the register header sw/include/cpo_bist_regs.h can't be opened");
    defines = 0;
    registers = 0;
    while (!$feof(file)) begin
      line = "";
      status = $fgets(line, file);
      name = "";
      text = "";
      status = $sscanf(line, "#define %s %s", name, text);
      if (status == 2) begin
        defines = defines + 1;
        status = $sscanf(text, "0x%h", value);
        if (status != 1) status = $sscanf(text, "%d", value);
        wanted = spec_define(name);
        if (status != 1) begin
          $display("header: %0s has the value %0s, which the test can't read", name, text);
          tb_error("a header value could not be read");
        end else if (!wanted[32]) begin
          $display("header: %0s is not a name of the register map", name);
          tb_error("the header defines a name that the specification does not give");
        end else if (wanted[31:0] !== value) begin
          $display("header: %0s is %h, the specification gives %h", name, value, wanted[31:0]);
          tb_error("a header value differs from the specification");
        end
        if (status == 1 && wanted[32] && is_register_name(name)) begin
          registers = registers + 1;
          apb_access(1'b0, value[11:0], 32'd0, 4'h0);
          if (apb_err !== 1'b0) begin
            $display("header: the block refuses a read of %0s at %h", name, value);
            tb_error("a register of the header is not mapped in the block");
          end
        end
      end
    end
    $fclose(file);
    $display("header: %0d definitions read, %0d register offsets read from the block", defines,
             registers);
    if (registers != 26) tb_error("the header does not list the 26 registers of the map");
    if (defines < 100) tb_error("the header has fewer definitions than expected");
  end
endtask

function automatic is_register_name(input [8*48-1:0] name);
  integer length;
  reg [8*48-1:0] prefix;
  begin
    // A string sits in the low bytes, so its first 13 characters end at byte length - 13
    length = 0;
    while (length < 48 && name[8*length+:8] != 8'd0) length = length + 1;
    prefix = name >> (8 * (length - 13));
    is_register_name = length >= 13 && prefix[8*13-1:0] == "CPO_BIST_REG_";
  end
endfunction
