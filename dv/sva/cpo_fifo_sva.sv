// FIFO checks

module cpo_fifo_sva #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

    default clocking cb @(posedge clk);
    endclocking

    // Hold look-back checks off just after reset
    logic reset_recent;

    cpo_sva_reset_guard #(
        .LOOK_BACK(1)
    ) u_reset_guard (
        .clk(clk),
        .rst_n(rst_n),
        .reset_recent(reset_recent)
    );

    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    logic [WIDTH-1:0] model_queue[$];

    // Mirror the contents
    always @(posedge clk) begin
        if (!rst_n) begin
            model_queue.delete();
        end else begin
            if (out_valid && out_ready) begin
                void'(model_queue.pop_front());
            end
            if (in_valid && in_ready) begin
                model_queue.push_back(in_data);
            end
        end
    end

    // Check occupancy
    a_level_range :
    assert property (32'(level) <= DEPTH);

    a_level_model :
    assert property (32'(level) == model_queue.size());

    a_ready_not_full :
    assert property (disable iff ($sampled(reset_recent)) in_ready == (32'(level) != DEPTH));

    a_valid_not_empty :
    assert property (out_valid == (level != 0));

    // Check order and data
    // Compare with case equality, because unknown bits that the writer leaves undefined must come
    // out unchanged.
    a_out_data :
    assert property (out_valid |-> model_queue.size() != 0 && out_data === model_queue[0]);

    // Check the output is held until taken
    a_out_stable :
    assert property (disable iff ($sampled(reset_recent)) out_valid && !out_ready |=> out_valid && $stable(out_data));

    // Check the input is closed in reset
    a_reset_closed :
    assert property (disable iff (1'b0) !rst_n |=> !in_ready);

    c_full :
    cover property (32'(level) == DEPTH);

    c_push_pop_full_rate :
    cover property ((in_valid && in_ready && out_valid && out_ready) [* 4]);

endmodule

bind cpo_fifo cpo_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .level(level)
);
