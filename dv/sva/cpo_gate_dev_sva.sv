// Gate device-read slot checks

`include "cpo_defs.vh"

module cpo_gate_dev_sva (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic valid_reg,
    input logic lock_active,
    input logic [`CPO_SKEW_W-1:0] cfg_skew,
    input logic gate_discard,
    input logic issue_locked,
    input logic ar_valid,
    input logic ar_ready,
    input logic answer,
    input logic writes_clear,
    input logic log_room
);

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    // Count cycles since the read entered the slot
    logic [7:0] held;

    always @(posedge clk) begin
        if (!rst_n || load) begin
            held <= '0;
        end else if (held != '1) begin
            held <= held + 1'b1;
        end
    end

    // Check the comparator and the discard had time to stop the read
    a_hold_in_lock :
    assert property (lock_active && ar_valid && !issue_locked |-> 32'(held) >= 32'(cfg_skew) + 4);

    // Note a read left waiting for ARREADY
    logic presented;

    always @(posedge clk) begin
        if (!rst_n) begin
            presented <= 1'b0;
        end else begin
            presented <= ar_valid && !ar_ready;
        end
    end

    // Check the release conditions when a read is first presented
    // A presented read must stay up until it is taken, so the conditions may fall meanwhile.
    a_no_issue_in_discard :
    assert property (ar_valid && !issue_locked && !presented |->
        !gate_discard && writes_clear && log_room);

    a_load_when_free :
    assert property (load |-> !valid_reg);

    a_answer_or_issue :
    assert property (answer |-> !(ar_valid && ar_ready));

    a_issue_held :
    assert property (ar_valid && !ar_ready |=> ar_valid);

    c_answer :
    cover property (answer);
    c_issue_in_lock :
    cover property (lock_active && ar_valid && ar_ready);

endmodule

bind cpo_gate_dev cpo_gate_dev_sva u_gate_dev_sva (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .valid_reg(valid_reg),
    .lock_active(lock_active),
    .cfg_skew(cfg_skew),
    .gate_discard(gate_discard),
    .issue_locked(issue_locked),
    .ar_valid(ar_valid),
    .ar_ready(ar_ready),
    .answer(answer),
    .writes_clear(writes_clear),
    .log_room(log_room)
);
