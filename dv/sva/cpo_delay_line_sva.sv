// Delay line assertions

`include "cpo_defs.vh"

module cpo_delay_line_sva #(
    parameter WIDTH = 8,
    parameter DEPTH = `CPO_SKEW_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic record,
    input logic [`CPO_SKEW_W-1:0] skew,
    input logic [WIDTH-1:0] in_data,
    input logic [WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH)-1:0] wr_ptr,
    input logic [$clog2(DEPTH)-1:0] rd_ptr,
    input logic [$clog2(DEPTH+1)-1:0] fill,
    input logic [`CPO_SKEW_W-1:0] skew_taken
);

    // Hold look-back checks off just after reset
    logic reset_recent;

    cpo_sva_reset_guard #(
        .LOOK_BACK(1)
    ) u_reset_guard (
        .clk(clk),
        .rst_n(rst_n),
        .reset_recent(reset_recent)
    );

    logic [WIDTH-1:0] history[DEPTH];
    logic [DEPTH-1:0] history_valid;
    logic filled;

    assign filled = (fill >= skew);

    // Keep an independent copy of the last DEPTH inputs
    always_ff @(posedge clk) begin
        if (!rst_n || !record) begin
            history_valid <= '0;
        end else begin
            history_valid <= {history_valid[DEPTH-2:0], 1'b1};
        end
        history[0] <= in_data;
        for (int stage = 1; stage < DEPTH; stage++) begin
            history[stage] <= history[stage-1];
        end
    end

    initial begin
        assert (DEPTH >= 2)
        else $error("delay line depth must be at least 2");
    end

    // Check the settings
    a_skew_range :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        record |-> (skew >= 1 && skew <= DEPTH));

    a_skew_stable :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        record && $past(record) |-> $stable(skew));

    a_skew_taken :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        record |-> skew_taken == skew);

    // Check the pointers
    a_pointer_range :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        wr_ptr < DEPTH && rd_ptr < DEPTH && fill <= DEPTH);

    a_pointer_distance :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        skew >= 3 && skew <= DEPTH && $stable(
        skew
    ) |-> rd_ptr == (32'(wr_ptr) + DEPTH + 2 - 32'(skew)) % DEPTH);

    a_clear :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !record |=> wr_ptr == 0 && fill == 0);

    a_fill_counts :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        record && fill < DEPTH |=> fill == $past(fill) + 1);

    // Check the delay itself
    a_filled_after_skew :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        skew >= 1 && skew <= DEPTH |-> filled == history_valid[skew-1]);

    a_delayed_data :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        filled |-> out_data === history[skew-1]);

    a_quiet_until_filled :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !filled |-> out_data == '0);

endmodule

bind cpo_delay_line cpo_delay_line_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cpo_delay_line_sva (
    .clk(clk),
    .rst_n(rst_n),
    .record(record),
    .skew(skew),
    .in_data(in_data),
    .out_data(out_data),
    .wr_ptr(wr_ptr_reg),
    .rd_ptr(rd_ptr_reg),
    .fill(fill_reg),
    .skew_taken(skew_reg)
);
