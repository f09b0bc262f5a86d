// Logic BIST test plan cover points

`include "cpo_bist_defs.vh"

module tb_bist_cov (
    input wire clk,
    input wire rst_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire s_apb_pready,
    input wire [31:0] s_apb_prdata,
    input wire s_apb_pslverr,
    input wire irq_o,
    input wire [3:0] core_test_mode,
    input wire [3:0] core_scan_en,
    input wire [3:0] core_clk_en,
    input wire [`CPO_BIST_STEP_ID_W-1:0] status_step
);

  localparam GAP_MAX = 5'd31;

  // Settings as written, and as taken by the last start
  reg [1:0] core_written;
  reg [1:0] mode_written;
  reg [4:0] divider_written;
  reg [1:0] pulses_written;
  reg [1:0] core_active;
  reg [1:0] mode_active;
  reg [4:0] divider_active;
  reg [1:0] pulses_active;

  // Port of the core under test
  reg [4:0] strobe_gap;
  reg strobe_seen;
  reg in_capture;
  reg [2:0] capture_pulses;

  wire access = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr;
  wire written = access && s_apb_pwrite;
  wire ctrl_write = written && s_apb_paddr == `CPO_BIST_REG_CTRL;
  wire start_taken = ctrl_write && s_apb_pwdata[0];
  wire abort_written = ctrl_write && s_apb_pwdata[1];
  wire status_read = access && !s_apb_pwrite && s_apb_paddr == `CPO_BIST_REG_STATUS;
  wire [3:0] result_read = s_apb_prdata[11:8];
  wire ended_read = status_read && !s_apb_prdata[0] && irq_o;

  wire test_mode = core_test_mode[core_active];
  wire scan_en = core_scan_en[core_active];
  wire clk_en = core_clk_en[core_active];
  wire strobe = test_mode && scan_en && clk_en;
  wire step_at_divider = strobe && strobe_seen && strobe_gap == divider_active;
  wire capture_done = test_mode && scan_en && in_capture;

  // Follow the settings through the register port
  always @(posedge clk) begin
    if (!rst_n) begin
      core_written <= 2'd0;
      mode_written <= `CPO_BIST_MODE_PRPG;
      divider_written <= 5'd1;
      pulses_written <= 2'd1;
      core_active <= 2'd0;
      mode_active <= `CPO_BIST_MODE_PRPG;
      divider_active <= 5'd1;
      pulses_active <= 2'd1;
    end else begin
      if (written && s_apb_paddr == `CPO_BIST_REG_CORE) core_written <= s_apb_pwdata[1:0];
      if (written && s_apb_paddr == `CPO_BIST_REG_MODE) mode_written <= s_apb_pwdata[1:0];
      if (written && s_apb_paddr == `CPO_BIST_REG_CAPTURE) begin
        pulses_written <= s_apb_pwdata[1:0];
        divider_written <= s_apb_pwdata[20:16];
      end
      if (start_taken) begin
        core_active <= core_written;
        mode_active <= mode_written;
        divider_active <= divider_written;
        pulses_active <= pulses_written;
      end
    end
  end

  // Measure strobe spacing and capture pulses
  always @(posedge clk) begin
    if (!rst_n || !test_mode || !scan_en) begin
      strobe_seen <= 1'b0;
      strobe_gap <= 5'd0;
    end else if (strobe) begin
      strobe_seen <= 1'b1;
      strobe_gap <= 5'd1;
    end else if (strobe_gap != GAP_MAX) begin
      strobe_gap <= strobe_gap + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !test_mode || scan_en) begin
      in_capture <= 1'b0;
      capture_pulses <= 3'd0;
    end else begin
      in_capture <= 1'b1;
      if (clk_en) capture_pulses <= capture_pulses + 3'd1;
    end
  end

  // Results, read in STATUS once the test has ended
  c_end_pass :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_PASS);
  c_end_sig_fail :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_SIG_FAIL);
  c_end_chain_fail :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_CHAIN_FAIL);
  c_end_denied :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_DENIED);
  c_end_offline_timeout :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_OFFLINE_TMO);
  c_end_fetch_error :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_FETCH_ERROR);
  c_end_fetch_timeout :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_FETCH_TMO);
  c_end_aborted :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_ABORTED);

  // Aborts, by the step that STATUS shows in the access cycle
  c_abort_idle :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_IDLE);
  c_abort_offline :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_OFFLINE);
  c_abort_enter :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_ENTER);
  c_abort_chain :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_CHAIN);
  c_abort_load :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_LOAD);
  c_abort_capture :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_CAPTURE);
  c_abort_unload :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_UNLOAD);
  c_abort_compare :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_COMPARE);
  c_abort_exit :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_EXIT);
  c_abort_online :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_ONLINE);
  c_abort_drain :
  cover property (@(posedge clk) rst_n && abort_written && status_step == `CPO_BIST_ST_DRAIN);

  // Modes, each in a test that passed
  c_mode_prpg :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_PASS &&
                  mode_active == `CPO_BIST_MODE_PRPG);
  c_mode_det :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_PASS &&
                  mode_active == `CPO_BIST_MODE_DET);
  c_mode_chain :
  cover property (@(posedge clk) rst_n && ended_read && result_read == `CPO_BIST_RES_PASS &&
                  mode_active == `CPO_BIST_MODE_CHAIN);

  // Dividers, each seen as two strobes one divider apart
  c_divider_1 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd1);
  c_divider_2 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd2);
  c_divider_3 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd3);
  c_divider_4 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd4);
  c_divider_5 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd5);
  c_divider_6 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd6);
  c_divider_7 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd7);
  c_divider_8 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd8);
  c_divider_9 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd9);
  c_divider_10 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd10);
  c_divider_11 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd11);
  c_divider_12 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd12);
  c_divider_13 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd13);
  c_divider_14 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd14);
  c_divider_15 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd15);
  c_divider_16 :
  cover property (@(posedge clk) rst_n && step_at_divider && divider_active == 5'd16);

  // Capture pulses, counted when the capture's second settle begins
  c_pulses_1 :
  cover property (@(posedge clk) rst_n && capture_done && capture_pulses == 3'd1 &&
                  pulses_active == 2'd1);
  c_pulses_2 :
  cover property (@(posedge clk) rst_n && capture_done && capture_pulses == 3'd2 &&
                  pulses_active == 2'd2);

endmodule

// Bind into the testbench, so that only the coverage build compiles the plan
bind tb_bist tb_bist_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .irq_o(irq_o),
    .core_test_mode(core_test_mode),
    .core_scan_en(core_scan_en),
    .core_clk_en(core_clk_en),
    .status_step(dut.u_regs.step_shown)
);
