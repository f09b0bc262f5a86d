// Offline requester and handshake monitor of one core

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_offline (
    input wire clk,
    input wire rst_n,
    input wire [63:0] cycle,
    input wire [1:0] core_index,

    // Requester flop and its next value, set by the tests
    input wire want,
    output reg req,
    input wire check_protocol,

    // Expectations of the running test: outcome (0 any, 1 ack, 2 deny at once, 3 deny by a
    // timeout), timeout fields (0 unchecked) and a drain held at the release
    input wire [1:0] expect_outcome,
    input wire [4:0] drain_log,
    input wire [4:0] flush_log,
    input wire hold_drain,

    // Block ports of this core
    input wire ack,
    input wire deny,
    input wire drain_req,
    input wire drain_ack,
    input wire flush_req,
    input wire flush_ack,
    input wire st_valid,
    input wire awready,
    input wire wready,
    input wire arready,
    input wire bvalid,
    input wire rvalid,

    // Cycles of the last handshake, each known by the end of its cycle (ack_at a cycle earlier)
    output reg [63:0] seen_at,
    output reg [63:0] drain_seen_at,
    output reg [63:0] flush_seen_at,
    output reg [63:0] ack_at,
    output reg [63:0] deny_at,
    output reg [63:0] drop_at,
    output reg [2:0] state,
    output reg timed_out
);

  // Keep one compiled copy of the model for all its instances
  /* verilator no_inline_module */

  localparam IDLE = 3'd0;
  localparam SEEN = 3'd1;
  localparam DRAIN = 3'd2;
  localparam FLUSH = 3'd3;
  localparam ISOLATED = 3'd4;
  localparam RELEASE = 3'd5;
  localparam DENIED = 3'd6;
  localparam DENY_END = 3'd7;

  integer error_count;
  reg [8*128-1:0] error_text;
  integer accepts;
  integer denials;
  integer releases;
  reg last_req;
  reg last_ack;
  reg last_deny;
  reg last_rst_n;
  reg [63:0] wait_begin;
  reg [63:0] deny_due;
  reg [4:0] run_drain_log;
  reg [4:0] run_flush_log;

  task automatic monitor_error(input [8*128-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] offline%0d ERROR: %0s", cycle, core_index, text);
    end
  endtask

  initial begin
    req = 1'b0;
    error_count = 0;
    error_text = "";
    accepts = 0;
    denials = 0;
    releases = 0;
    state = IDLE;
    timed_out = 1'b0;
    last_req = 1'b0;
    last_ack = 1'b0;
    last_deny = 1'b0;
    last_rst_n = 1'b0;
    seen_at = 64'd0;
    drain_seen_at = 64'd0;
    flush_seen_at = 64'd0;
    ack_at = 64'd0;
    deny_at = 64'd0;
    drop_at = 64'd0;
    wait_begin = 64'd0;
    deny_due = 64'd0;
    run_drain_log = 5'd0;
    run_flush_log = 5'd0;
  end

  // Expected deny cycle of a wait that begins in cycle 'start', or never when the field is unknown
  function automatic [63:0] timeout_cycle(input [63:0] start, input [4:0] field);
    timeout_cycle = (field == 5'd0) ? 64'hFFFF_FFFF_FFFF_FFFF : start + (64'd1 << field) + 64'd1;
  endfunction

  // Check the drain and flush requests in the cycle a timeout denies
  task automatic check_timeout_deny(input [63:0] due);
    begin
      timed_out = 1'b1;
      if (cycle != due && due != 64'hFFFF_FFFF_FFFF_FFFF) begin
        $display("[%0d] offline%0d wait began in cycle %0d, deny expected in cycle %0d", cycle,
                 core_index, wait_begin, due);
        monitor_error("a timeout deny came in another cycle than w + 2^k + 1");
      end
      if (flush_req) monitor_error("flush_req stayed high in the cycle of a timeout deny");
      if (drain_req != hold_drain)
        monitor_error(hold_drain ? "drain_req fell at a timeout deny in fault mode" :
                      "drain_req stayed high in the cycle of a timeout deny");
      if (expect_outcome != 2'd3 && expect_outcome != 2'd0)
        monitor_error("a request timed out that was expected to be answered otherwise");
    end
  endtask

  // Check that nothing reaches an isolated core
  task automatic check_isolated;
    begin
      if (awready || wready || arready || bvalid || rvalid) begin
        $display("[%0d] offline%0d isolated: AWREADY %b WREADY %b ARREADY %b BVALID %b RVALID %b",
                 cycle, core_index, awready, wready, arready, bvalid, rvalid);
        monitor_error("a ready or response reached an isolated core");
      end
      if (!drain_req || !flush_req)
        monitor_error("drain_req or flush_req fell while the core was offline");
    end
  endtask

  always @(posedge clk) begin : step
    // Check the requester's own side of the protocol
    if (check_protocol && rst_n && last_rst_n) begin
      if (!req && last_req && !last_ack && !last_deny)
        monitor_error("the requester dropped a request before its answer");
      if (req && !last_req && (last_ack || last_deny))
        monitor_error("the requester raised a request before ack and deny were low");
    end
    if (ack && deny) monitor_error("offline_ack and offline_deny both high");

    if (!rst_n) begin
      state = IDLE;
      if (!last_rst_n && (ack || deny)) monitor_error("offline_ack or offline_deny high in reset");
    end else begin
      case (state)
        IDLE: begin
          if (ack || deny) monitor_error("an answer with no request");
          if (req) begin
            seen_at = cycle;
            run_drain_log = drain_log;
            run_flush_log = flush_log;
            timed_out = 1'b0;
            state = SEEN;
          end
        end

        // The cycle after the request was seen
        SEEN: begin
          if (ack) monitor_error("offline_ack rose in the cycle after the request");
          if (deny) begin
            deny_at = cycle;
            denials = denials + 1;
            if (expect_outcome == 2'd1 || expect_outcome == 2'd3)
              monitor_error("a request expected to be accepted was denied");
            state = DENIED;
          end else if (drain_req && !flush_req) begin
            accepts = accepts + 1;
            if (expect_outcome == 2'd2) monitor_error("a request expected to be denied was accepted");
            wait_begin = cycle;
            deny_due = timeout_cycle(cycle, run_drain_log);
            state = DRAIN;
          end else monitor_error("no deny and no drain request in the cycle after the request");
        end
        default: ;
      endcase

      // Drain wait, from t + 1
      if (state == DRAIN) begin
        if (ack) monitor_error("offline_ack rose before the flush");
        if (deny) begin
          deny_at = cycle;
          denials = denials + 1;
          check_timeout_deny(deny_due);
          state = DENIED;
        end else if (!drain_req || flush_req) begin
          monitor_error("drain_req fell or flush_req rose before drain_ack");
          state = IDLE;
        end else begin
          if (cycle >= deny_due) monitor_error("the drain wait outlived its timeout");
          if (drain_ack) begin
            drain_seen_at = cycle;
            wait_begin = cycle + 64'd1;
            deny_due = timeout_cycle(cycle + 64'd1, run_flush_log);
            state = FLUSH;
          end
        end
      end else if (state == FLUSH && cycle == drain_seen_at + 64'd1) begin
        // First flush cycle, d + 1
        if (!flush_req || !drain_req) monitor_error("flush_req did not rise in the cycle after drain_ack");
        if (ack || deny) monitor_error("an answer in the first cycle of the flush");
        if (flush_ack) begin
          flush_seen_at = cycle;
          ack_at = cycle + 64'd1;
          state = ISOLATED;
        end
      end else if (state == FLUSH) begin
        if (ack) monitor_error("offline_ack rose before flush_ack");
        if (deny) begin
          deny_at = cycle;
          denials = denials + 1;
          check_timeout_deny(deny_due);
          state = DENIED;
        end else if (!flush_req || !drain_req) begin
          monitor_error("flush_req or drain_req fell before flush_ack");
          state = IDLE;
        end else begin
          if (cycle >= deny_due) monitor_error("the flush wait outlived its timeout");
          if (flush_ack) begin
            flush_seen_at = cycle;
            ack_at = cycle + 64'd1;
            state = ISOLATED;
          end
        end
      end else if (state == ISOLATED && cycle == flush_seen_at + 64'd1) begin
        // Acknowledge in f + 1
        if (!ack) monitor_error("offline_ack did not rise in the cycle after flush_ack");
        if (expect_outcome == 2'd3) monitor_error("a request expected to time out was acknowledged");
        check_isolated();
        if (!req) begin
          drop_at = cycle;
          state = RELEASE;
        end
      end else if (state == ISOLATED) begin
        if (!ack) monitor_error("offline_ack fell while the request was high");
        check_isolated();
        if (!req) begin
          drop_at = cycle;
          state = RELEASE;
        end
      end else if (state == RELEASE && cycle == drop_at + 64'd1) begin
        // Release in r + 1
        if (!ack) monitor_error("offline_ack fell in the cycle after the request fell");
        if (flush_req) monitor_error("flush_req still high in the cycle after the release");
        if (drain_req != hold_drain)
          monitor_error(hold_drain ? "drain_req fell at a release in fault mode" :
                        "drain_req still high in the cycle after the release");
      end else if (state == RELEASE) begin
        if (ack) monitor_error("offline_ack still high two cycles after the request fell");
        releases = releases + 1;
        state = IDLE;
        if (req) monitor_error("a new request in the cycle the window closed");
      end

      // Denied request
      if (state == DENIED && cycle != deny_at) begin
        if (!deny) monitor_error("offline_deny fell while the request was high");
        if (ack) monitor_error("offline_ack rose on a denied request");
        if (!req) begin
          drop_at = cycle;
          state = DENY_END;
        end
      end else if (state == DENIED && !req) begin
        drop_at = cycle;
        state = DENY_END;
      end else if (state == DENY_END && cycle == drop_at + 64'd1) begin
        if (deny) monitor_error("offline_deny still high in the cycle after the request fell");
        state = IDLE;
        if (req) monitor_error("a new request in the cycle the deny fell");
      end

      // Nothing of a pair operation reaches the core in its window
      if ((state == DRAIN || state == FLUSH || state == ISOLATED) && st_valid)
        monitor_error("a state-port request reached a core in its offline window");
    end

    last_req = req;
    last_ack = ack;
    last_deny = deny;
    last_rst_n = rst_n;

    // Requester flop, which a reset of the block leaves alone
    req <= want;
  end

endmodule
