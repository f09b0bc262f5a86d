// AXI4 read memory holding the pattern stream

`include "tb_bist_defs.svh"

module tb_bist_mem (
    input clk,
    input rst_n,
    input [63:0] cycle,
    input [5:0] arid,
    input [39:0] araddr,
    input [7:0] arlen,
    input [2:0] arsize,
    input [1:0] arburst,
    input arlock,
    input [3:0] arcache,
    input [2:0] arprot,
    input arvalid,
    output reg arready,
    output reg [5:0] rid,
    output reg [127:0] rdata,
    output reg [1:0] rresp,
    output reg rlast,
    output reg rvalid,
    input rready
);

  `include "tb_bist_func.svh"

  localparam QUEUE = 64;

  // Settings, written by the tests
  reg [63:0] data_seed;
  reg [1:0] latency_mode;
  integer first_latency;
  integer latency_min;
  integer latency_max;
  integer gap_percent;
  integer arready_percent;
  reg error_enable;
  reg [39:0] error_address;
  reg [1:0] error_resp;
  reg [63:0] random_state;

  // Stream expected by the running test
  reg [39:0] stream_base;
  reg [35:0] stream_beats;
  reg [35:0] next_beat;

  // Statistics
  integer bursts;
  integer beats_sent;
  integer outstanding;
  integer max_outstanding;
  reg [63:0] last_ar_cycle;
  reg [63:0] first_ar_cycle;
  reg [63:0] last_present_cycle;
  reg [63:0] last_r_cycle;
  reg [63:0] error_cycle;
  reg error_sent;
  integer ar_after_error;

  integer error_count;
  reg [8*160-1:0] error_text;

  // Accepted bursts, oldest first
  reg [39:0] queue_address[0:QUEUE-1];
  reg [7:0] queue_length[0:QUEUE-1];
  reg [63:0] queue_due[0:QUEUE-1];
  integer queue_head;
  integer queue_tail;
  integer beat_index;

  // Address channel hold check
  reg held_valid;
  reg [63:0] held_payload;
  reg armed;
  reg [63:0] reset_edges;

  initial begin
    data_seed = 64'h1234_5678_9ABC_DEF0;
    latency_mode = `TB_LAT_FIXED;
    first_latency = 8;
    latency_min = 4;
    latency_max = 40;
    gap_percent = 0;
    arready_percent = 100;
    error_enable = 1'b0;
    error_address = 40'd0;
    error_resp = 2'b10;
    random_state = 64'd1;
    stream_base = 40'd0;
    stream_beats = 36'd0;
    next_beat = 36'd0;
    bursts = 0;
    beats_sent = 0;
    outstanding = 0;
    max_outstanding = 0;
    last_ar_cycle = 64'd0;
    first_ar_cycle = 64'd0;
    last_present_cycle = 64'd0;
    last_r_cycle = 64'd0;
    error_cycle = 64'd0;
    error_sent = 1'b0;
    ar_after_error = 0;
    error_count = 0;
    error_text = "";
    queue_head = 0;
    queue_tail = 0;
    beat_index = 0;
    held_valid = 1'b0;
    held_payload = 64'd0;
    armed = 1'b0;
    reset_edges = 64'd0;
  end

  task automatic report(input [8*160-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] memory ERROR: %0s", cycle, text);
    end
  endtask

  function automatic integer random_below(input integer limit);
    begin
      random_state = xorshift(random_state);
      random_below = (limit <= 0) ? 0 : random_state[62:32] % limit;
    end
  endfunction

  function automatic [63:0] xorshift(input [63:0] value);
    reg [63:0] z;
    begin
      z = (value == 64'd0) ? 64'h2545_F491_4F6C_DD1D : value;
      z = z ^ (z << 13);
      z = z ^ (z >> 7);
      xorshift = z ^ (z << 17);
    end
  endfunction

  // Start a new stream, called when a test starts
  task automatic new_stream(input [39:0] base, input [35:0] beats);
    begin
      if (outstanding != 0) report("a burst was still outstanding when a test started");
      stream_base = base;
      stream_beats = beats;
      next_beat = 36'd0;
      bursts = 0;
      beats_sent = 0;
      max_outstanding = 0;
      error_sent = 1'b0;
      ar_after_error = 0;
    end
  endtask

  // Rules that the specification states for every read burst
  task automatic check_burst;
    reg [35:0] first_block;
    reg [35:0] end_beat;
    begin
      if (arid !== `CPO_BIST_AXI_ID || arsize !== 3'd4 || arburst !== 2'b01 || arlock !== 1'b0 ||
          arcache !== `CPO_BIST_ARCACHE || arprot !== `CPO_BIST_ARPROT)
        report("ARID, ARSIZE, ARBURST, ARLOCK, ARCACHE or ARPROT differs from its fixed value");
      if (araddr[3:0] !== 4'd0) report("ARADDR is not 16-byte aligned");
      if (arlen > 8'd7) report("a burst is longer than 8 beats");
      if (araddr[6:4] + arlen > 8'd7) report("a burst crosses a 128-byte boundary");
      if (araddr[11:4] + arlen > 8'd255) report("a burst crosses a 4 KB boundary");
      if (araddr !== stream_base + {next_beat, 4'd0}) begin
        $display("[%0d] ARADDR %h, expected beat %0d at %h", cycle, araddr, next_beat,
                 stream_base + {next_beat, 4'd0});
        report("a burst does not continue the stream in address order");
      end
      end_beat = next_beat + arlen + 1;
      if (end_beat > stream_beats) report("a burst reads past the end of the stream");
      else if (araddr[6:4] + arlen != 8'd7 && end_beat != stream_beats)
        report("a burst ends before a 128-byte boundary and before the stream's last beat");
      if (error_sent && cycle > error_cycle + 2 && last_present_cycle == cycle)
        ar_after_error = ar_after_error + 1;
      next_beat = end_beat;
    end
  endtask

  function automatic integer latency;
    latency = (latency_mode == `TB_LAT_FIXED) ? first_latency :
              latency_min + random_below(latency_max - latency_min + 1);
  endfunction

  always @(posedge clk) begin : channels
    reg [63:0] payload;
    reg take;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= 2'b00;
      rid <= 6'd0;
      rdata <= 128'd0;
      queue_head = 0;
      queue_tail = 0;
      beat_index = 0;
      outstanding = 0;
      held_valid = 1'b0;
      armed = 1'b1;
      reset_edges = 64'd0;
    end else begin
      reset_edges = reset_edges + 1;

      // Read data ready in every cycle from cycle 1 on
      if (armed && cycle >= 64'd1 && rready !== 1'b1) report("RREADY low after cycle 0");
      if (armed && ^{arvalid, rready} === 1'bx) report("ARVALID or RREADY unknown");

      // Address channel
      payload = mix64({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot});
      if (held_valid && (arvalid !== 1'b1 || payload !== held_payload))
        report("the read address changed or dropped before ARREADY");
      if (arvalid === 1'b1 && !held_valid) last_present_cycle = cycle;
      held_valid = arvalid && !arready;
      held_payload = payload;
      if (arvalid && arready) begin
        check_burst;
        if (outstanding >= QUEUE) report("more bursts outstanding than the memory model holds");
        queue_address[queue_tail%QUEUE] = araddr;
        queue_length[queue_tail%QUEUE] = arlen;
        queue_due[queue_tail%QUEUE] = cycle + latency();
        queue_tail = queue_tail + 1;
        outstanding = outstanding + 1;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (bursts == 0) first_ar_cycle = cycle;
        bursts = bursts + 1;
        last_ar_cycle = cycle;
      end
      arready <= random_below(100) < arready_percent;

      // Data channel
      if (rvalid && rready) begin
        beats_sent = beats_sent + 1;
        last_r_cycle = cycle;
        if (rresp[1]) begin
          error_sent = 1'b1;
          error_cycle = cycle;
        end
        if (rlast) begin
          queue_head = queue_head + 1;
          outstanding = outstanding - 1;
          beat_index = 0;
        end else beat_index = beat_index + 1;
      end
      take = !(rvalid && !rready) && queue_head != queue_tail &&
          queue_due[queue_head%QUEUE] <= cycle + 1 &&
          (beat_index != 0 ? random_below(100) >= gap_percent : 1'b1);
      if (rvalid && !rready) begin
        // Hold the beat
      end else if (take) begin
        payload[39:0] = queue_address[queue_head%QUEUE] + (beat_index << 4);
        rvalid <= 1'b1;
        rid <= `CPO_BIST_AXI_ID;
        rdata <= beat_data(data_seed, payload[39:0]);
        rresp <= (error_enable && payload[39:0] == error_address) ? error_resp : 2'b00;
        rlast <= beat_index == queue_length[queue_head%QUEUE];
      end else begin
        rvalid <= 1'b0;
        rlast <= 1'b0;
      end
    end
  end

endmodule
