// Logic BIST reference model

`include "tb_bist_defs.svh"

module tb_bist_ref (
    input request,
    output reg done,
    input [64*`TB_LEN_W-1:0] lengths,
    input [5:0] fault_kind,
    input [11:0] fault_chain,
    input [2*`TB_DEPTH_W-1:0] fault_flop,
    input [1:0] fault_value,
    input [1:0] mode,
    input chain_first,
    input [1:0] pulses,
    input [3:0] init,
    input [16:0] length,
    input [24:0] patterns,
    input [63:0] seed,
    input [63:0] mask,
    input [39:0] base,
    input [63:0] data_seed,
    output reg [63:0] signature,
    output reg chain_failed,
    output reg [5:0] fail_first,
    output reg [6:0] fail_count,
    output reg [35:0] beats
);

  `include "tb_bist_func.svh"
  `include "tb_bist_chains.svh"

  // Scan path registers, ring generator and MISR
  reg [63:0] st;
  reg [63:0] si;
  reg [63:0] so;
  reg [63:0] generator;
  reg [63:0] misr;
  reg [63:0] history[0:2];
  reg [63:0] failing;
  reg [63:0] step;

  initial begin
    done = 1'b0;
    head = '0;
    longest = 1;
    valid_lengths = '0;
    chains_fill(64'h0F11);
    last_capture = 1'b0;
    slow_rose = 1'b0;
  end

  // Channel bits of a step of the stream
  function automatic [7:0] channels(input [63:0] index);
    reg [127:0] data;
    reg [39:0] address;
    begin
      address = base + {index[39:4], 4'd0};
      data = beat_data(data_seed, address);
      channels = data[index[3:0]*8+:8];
    end
  endfunction

  // One strobe step. Every scan path register moves on the same edge, each from the values
  // before it, so the MISR takes the SO of the previous strobe.
  task automatic strobe(input [63:0] stimulus, input feed_misr);
    reg [63:0] out;
    begin
      out = chains_out(lengths, fault_kind, fault_chain, fault_value);
      if (feed_misr) misr = misr_step(misr, so & ~mask);
      chains_shift(si, fault_kind, fault_chain, fault_flop, fault_value);
      si = st;
      st = stimulus;
      so = out;
    end
  endtask

  // Chain test, checking E(n) against the inverse of E(n - 2)
  task automatic chain_test;
    integer n;
    begin
      failing = 64'd0;
      for (n = 1; n <= 2 * length + `CPO_BIST_PIPE; n = n + 1) begin
        strobe(((n - 1) % 4 < 2) ? {64{1'b1}} : 64'd0, 1'b0);
        history[n%3] = so;
        if (n >= length + 3) failing = failing | ~(history[n%3] ^ history[(n+1)%3]);
      end
      failing = failing & ~mask;
      chain_failed = failing != 64'd0;
      fail_count = 0;
      fail_first = 0;
      for (n = 63; n >= 0; n = n - 1)
        if (failing[n]) begin
          fail_count = fail_count + 1;
          fail_first = n;
        end
    end
  endtask

  task automatic load(input integer pattern);
    integer index;
    begin
      if (mode == `CPO_BIST_MODE_DET) begin
        generator = 64'd0;
        for (index = 0; index < init; index = index + 1) begin
          generator = ring_step(generator, channels(step), 1'b1);
          step = step + 1;
        end
      end
      for (index = 0; index < length + `CPO_BIST_PIPE; index = index + 1) begin
        strobe(phase_shift(generator), pattern > 0);
        generator = ring_step(generator, channels(step), mode == `CPO_BIST_MODE_DET);
        step = step + 1;
      end
    end
  endtask

  task automatic run;
    integer pattern;
    integer pulse;
    begin
      chains_lengths(lengths);
      chains_reset(64'h0);
      st = 64'd0;
      si = 64'd0;
      so = 64'd0;
      chain_failed = 1'b0;
      fail_first = 6'd0;
      fail_count = 7'd0;
      signature = 64'd0;
      beats = 36'd0;
      if (mode == `CPO_BIST_MODE_CHAIN || chain_first) chain_test;
      if (!chain_failed && mode != `CPO_BIST_MODE_CHAIN) begin
        misr = 64'd0;
        generator = seed;
        step = 64'd0;
        for (pattern = 0; pattern < patterns; pattern = pattern + 1) begin
          load(pattern);
          for (pulse = 0; pulse < pulses; pulse = pulse + 1)
            chains_capture(fault_kind, fault_chain, fault_flop, fault_value);
          last_capture = 1'b0;
        end
        for (pattern = 0; pattern < length + `CPO_BIST_PIPE; pattern = pattern + 1)
          strobe(64'd0, 1'b1);
        signature = misr;
        if (mode == `CPO_BIST_MODE_DET)
          beats = (patterns * (init + length + `CPO_BIST_PIPE) + 15) / 16;
      end
    end
  endtask

  always begin : service
    wait (request === 1'b1);
    run;
    done = 1'b1;
    wait (request === 1'b0);
    done = 1'b0;
  end

endmodule
