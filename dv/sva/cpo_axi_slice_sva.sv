// Register slice checks

module cpo_axi_slice_sva #(
    parameter int WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data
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
            if (m_valid && m_ready) begin
                void'(model_queue.pop_front());
            end
            if (s_valid && s_ready) begin
                model_queue.push_back(s_data);
            end
        end
    end

    // Check the output obeys AXI
    a_m_valid_held :
    assert property (disable iff ($sampled(reset_recent)) m_valid && !m_ready |=> m_valid && $stable(m_data));

    // Check order, data and the two-entry limit
    // Compare with case equality, because a beat can carry unknown bits that the sender leaves
    // undefined (W bytes with the strobe low) and the slice must pass them on unchanged.
    a_m_data :
    assert property (m_valid |-> model_queue.size() != 0 && m_data === model_queue[0]);

    a_occupancy :
    assert property (disable iff ($sampled(reset_recent)) model_queue.size() == 32'(m_valid) + 32'(!s_ready));

    // Check the port is closed in reset
    a_reset_closed :
    assert property (disable iff (1'b0) !rst_n |=> !s_ready);

    c_full_rate :
    cover property ((s_valid && s_ready && m_valid && m_ready) [* 4]);

    c_skid_used :
    cover property (m_valid && !s_ready);

endmodule

bind cpo_axi_slice cpo_axi_slice_sva #(
    .WIDTH(WIDTH)
) u_slice_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data)
);
