// Offline handshake model of Chirripo-DCLS

`include "tb_bist_defs.svh"

module tb_bist_offline (
    input clk,
    input rst_n,
    input [63:0] cycle,
    input [3:0] offline_req,
    output reg [3:0] offline_ack,
    output reg [3:0] offline_deny
);

  // Settings per core, written by the tests
  reg [1:0] answer[0:3];
  integer answer_delay[0:3];
  integer release_delay[0:3];
  reg [3:0] allowed;

  // Observed edges
  reg [63:0] req_rise[0:3];
  reg [63:0] req_fall[0:3];
  reg [63:0] answer_rise[0:3];
  reg [63:0] answer_fall[0:3];
  integer requests[0:3];

  integer error_count;
  reg [8*160-1:0] error_text;

  reg [3:0] last_req;
  reg [3:0] last_answer;
  reg [3:0] answered;
  reg [3:0] pending;
  integer counter[0:3];
  reg armed;

  initial begin : setup
    integer core;
    for (core = 0; core < 4; core = core + 1) begin
      answer[core] = `TB_ANSWER_ACK;
      answer_delay[core] = 10;
      release_delay[core] = 2;
      req_rise[core] = 64'd0;
      req_fall[core] = 64'd0;
      answer_rise[core] = 64'd0;
      answer_fall[core] = 64'd0;
      requests[core] = 0;
      counter[core] = 0;
    end
    allowed = 4'h0;
    error_count = 0;
    error_text = "";
    last_req = 4'h0;
    last_answer = 4'h0;
    answered = 4'h0;
    pending = 4'h0;
    armed = 1'b0;
  end

  task automatic report(input [8*160-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] offline ERROR: %0s", cycle, text);
    end
  endtask

  // Answer each request after its delay and release it after the request falls
  always @(posedge clk) begin : handshake
    integer core;
    if (!rst_n) begin
      // Outputs take their reset values at the first edge of reset
      if (armed && offline_req !== 4'h0) report("offline_req high in reset");
      armed = 1'b1;
      offline_ack <= 4'h0;
      offline_deny <= 4'h0;
      last_req = 4'h0;
      last_answer = 4'h0;
      answered = 4'h0;
      pending = 4'h0;
    end else begin
      if (^offline_req === 1'bx) report("offline_req unknown");
      for (core = 0; core < 4; core = core + 1) begin
        // Four-phase rules
        if (offline_req[core] && !last_req[core]) begin
          if (last_answer[core])
            report("offline_req rose while an answer was still high");
          if (!allowed[core]) begin
            $display("[%0d] offline_req of core %0d rose", cycle, core);
            report("offline_req rose for a core that is not under test");
          end
          req_rise[core] = cycle;
          requests[core] = requests[core] + 1;
          pending[core] = 1'b1;
          counter[core] = 0;
        end
        if (!offline_req[core] && last_req[core]) begin
          if (!last_answer[core]) report("offline_req fell before an answer was seen");
          req_fall[core] = cycle;
          counter[core] = 0;
        end

        // Answer and release
        if (offline_req[core] && pending[core]) begin
          counter[core] = counter[core] + 1;
          if (answer[core] != `TB_ANSWER_NONE && counter[core] >= answer_delay[core]) begin
            if (answer[core] != `TB_ANSWER_DENY) offline_ack[core] <= 1'b1;
            if (answer[core] != `TB_ANSWER_ACK) offline_deny[core] <= 1'b1;
            answered[core] = 1'b1;
            pending[core] = 1'b0;
            answer_rise[core] = cycle + 1;
          end
        end
        if (!offline_req[core] && answered[core]) begin
          counter[core] = counter[core] + 1;
          if (counter[core] >= release_delay[core]) begin
            offline_ack[core] <= 1'b0;
            offline_deny[core] <= 1'b0;
            answered[core] = 1'b0;
            answer_fall[core] = cycle + 1;
          end
        end
      end
      last_req = offline_req;
      last_answer = offline_ack | offline_deny;
      armed = 1'b0;
    end
  end

endmodule
