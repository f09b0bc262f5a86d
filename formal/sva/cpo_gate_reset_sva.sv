// Gated write buffer reset checks

`include "cpo_defs.vh"

module cpo_gate_reset_sva (
    input logic clk,
    input logic rst_n,
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready
);

    logic rst_q;
    logic rst_qq;

    always_ff @(posedge clk) begin
        rst_q <= rst_n;
        rst_qq <= rst_q;
    end

    // Quiet from the first reset edge until reset ends
    a_reset_quiet :
    assert property (@(posedge clk)
        (rst_q === 1'b0) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid &&
        !s_axi_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready &&
        !m_axi_rready);

    // Every ready is up in cycle 1
    a_ready_after_reset :
    assert property (@(posedge clk)
        (rst_q === 1'b1) && (rst_qq === 1'b0) |-> s_axi_awready && s_axi_wready && s_axi_arready &&
        m_axi_bready && m_axi_rready);

endmodule

bind cpo_gate cpo_gate_reset_sva u_gate_reset_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready(s_axi_wready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rvalid(s_axi_rvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_rready(m_axi_rready)
);
