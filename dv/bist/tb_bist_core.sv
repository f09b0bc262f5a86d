// Core scan model

`include "tb_bist_defs.svh"

module tb_bist_core (
    input clk,
    input rst_n,
    input [63:0] cycle,
    input [1:0] core_index,
    input [64*`TB_LEN_W-1:0] lengths,
    input [5:0] fault_kind,
    input [11:0] fault_chain,
    input [2*`TB_DEPTH_W-1:0] fault_flop,
    input [1:0] fault_value,
    input offline,
    input test_mode,
    input scan_en,
    input clk_en,
    input [63:0] scan_in,
    input core_reset,
    output reg [63:0] scan_out
);

  `include "tb_bist_func.svh"
  `include "tb_bist_chains.svh"

  // Pulse counts and port checks
  integer shift_pulses;
  integer capture_pulses;
  integer reset_pulses;
  integer functional_pulses;
  integer error_count;
  reg [8*160-1:0] error_text;
  reg armed;
  reg [63:0] functional_count;

  initial begin
    head = '0;
    longest = 1;
    valid_lengths = '0;
    chains_fill(64'h0F11);
    last_capture = 1'b0;
    slow_rose = 1'b0;
    shift_pulses = 0;
    capture_pulses = 0;
    reset_pulses = 0;
    functional_pulses = 0;
    error_count = 0;
    error_text = "";
    armed = 1'b0;
    functional_count = 64'd0;
  end

  task automatic report(input [8*160-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] core %0d ERROR: %0s", cycle, core_index, text);
    end
  endtask

  // Check the port of a core that is not offline
  task automatic check_port;
    begin
      if (!offline &&
          (test_mode !== 1'b0 || scan_en !== 1'b0 || clk_en !== 1'b1 || scan_in !== 64'd0 ||
           core_reset !== 1'b0)) begin
        $display("[%0d] core %0d: test_mode %b scan_en %b clk_en %b core_reset %b scan_in %h",
                 cycle, core_index, test_mode, scan_en, clk_en, core_reset, scan_in);
        report("a core that is not offline saw a test signal");
      end
      if (clk_en === 1'b0 && test_mode !== 1'b1)
        report("core_clk_en low while core_test_mode is low");
      if (^{test_mode, scan_en, clk_en, core_reset, scan_in} === 1'bx)
        report("an unknown value on the core test port");
    end
  endtask

  // Flops move only at the end of a cycle with the clock enabled
  always @(posedge clk) begin : model
    chains_lengths(lengths);
    if (armed) check_port;
    if (!rst_n) begin
      armed = 1'b1;
      chains_reset({core_index, 62'h5EED});
    end else if (clk_en === 1'b1) begin
      if (core_reset) begin
        reset_pulses = reset_pulses + 1;
        chains_reset({core_index, 62'h5EED});
      end else if (scan_en) begin
        shift_pulses = shift_pulses + 1;
        chains_shift(scan_in, fault_kind, fault_chain, fault_flop, fault_value);
      end else if (test_mode) begin
        capture_pulses = capture_pulses + 1;
        chains_capture(fault_kind, fault_chain, fault_flop, fault_value);
      end else begin
        // Functional cycle, a cheap stand-in for the running program
        functional_pulses = functional_pulses + 1;
        functional_count = functional_count + 1;
        flops[(head + functional_count % longest) % `TB_DEPTH] =
            flops[(head + functional_count % longest) % `TB_DEPTH] ^ mix64(functional_count);
        last_capture = 1'b0;
      end
    end else begin
      last_capture = 1'b0;
    end
    scan_out <= chains_out(lengths, fault_kind, fault_chain, fault_value);
  end

endmodule
