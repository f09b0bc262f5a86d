// Gate drain checks

`include "cpo_defs.vh"

module cpo_gate_drain_sva #(
    parameter int LINES = `CPO_LINES
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(LINES):0] commit_ptr,
    input logic [$clog2(LINES):0] read_ptr_reg,
    input logic [$clog2(LINES):0] ack_ptr_reg,
    input logic [2:0] slot_count_reg,
    input logic inflight_reg,
    input logic [3:0] slot_valid_reg,
    input logic [3:0] slot_aw_done_reg,
    input logic [1:0] w_slot_reg,
    input logic aw_go,
    input logic aw_device,
    input logic w_go,
    input logic rd_en,
    input logic b_valid
);

    localparam int PTR_W = $clog2(LINES) + 1;
    localparam int SLOTS = 4;

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    // Count lines whose address went out
    logic [PTR_W-1:0] issued;

    always @(posedge clk) begin
        if (!rst_n) begin
            issued <= '0;
        end else if (aw_go) begin
            issued <= issued + 1'b1;
        end
    end

    // Check the drain stays inside the committed lines
    a_read_committed :
    assert property (PTR_W'(read_ptr_reg - ack_ptr_reg) <= PTR_W'(commit_ptr - ack_ptr_reg));

    a_read_not_open :
    assert property (rd_en |-> read_ptr_reg != commit_ptr);

    a_issue_after_read :
    assert property (PTR_W'(issued - ack_ptr_reg) <= PTR_W'(read_ptr_reg - ack_ptr_reg));

    // Check each response belongs to an issued line
    a_b_expected :
    assert property (b_valid |-> issued != ack_ptr_reg);

    // Check a device line goes out alone
    a_device_alone :
    assert property (aw_go && aw_device |-> issued == ack_ptr_reg);

    a_slots_bounded :
    assert property (32'(slot_count_reg) + 32'(inflight_reg) <= SLOTS);

    a_slot_count :
    assert property (32'(slot_count_reg) == $countones(slot_valid_reg));

    a_w_after_aw :
    assert property (w_go |-> slot_aw_done_reg[w_slot_reg]);

    c_slots_full :
    cover property (&slot_valid_reg);
    c_device_line :
    cover property (aw_go && aw_device);

endmodule

bind cpo_gate_drain cpo_gate_drain_sva #(
    .LINES(LINES)
) u_gate_drain_sva (
    .clk(clk),
    .rst_n(rst_n),
    .commit_ptr(commit_ptr),
    .read_ptr_reg(read_ptr_reg),
    .ack_ptr_reg(ack_ptr_reg),
    .slot_count_reg(slot_count_reg),
    .inflight_reg(inflight_reg),
    .slot_valid_reg(slot_valid_reg),
    .slot_aw_done_reg(slot_aw_done_reg),
    .w_slot_reg(w_slot_reg),
    .aw_go(aw_go),
    .aw_device(aw_device),
    .w_go(w_go),
    .rd_en(rd_en),
    .b_valid(b_valid)
);
