// Pattern stream fetch

`include "cpo_bist_defs.vh"

module cpo_bist_fetch (
    input wire clk,
    input wire rst_n,

    // Active settings
    input wire [`CPO_BIST_BEAT_IDX_W-1:0] act_base,
    input wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    input wire [`CPO_BIST_LENGTH_W-1:0] act_length,
    input wire [`CPO_BIST_INIT_W-1:0] act_init,

    // Stream control
    input wire fetch_start,
    input wire fetch_stop,
    input wire take,
    output wire [`CPO_BIST_CHANNELS-1:0] slice,
    output wire stream_ready,
    output wire fetch_error,
    output wire idle,

    // AXI4 read address
    output wire [`CPO_BIST_ID_W-1:0] m_axi_arid,
    output wire [`CPO_BIST_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_BIST_LEN_W-1:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,

    // AXI4 read data
    input wire [`CPO_BIST_ID_W-1:0] m_axi_rid,
    input wire [`CPO_BIST_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

    assign slice = {`CPO_BIST_CHANNELS{1'b0}};
    assign stream_ready = 1'b0;
    assign fetch_error = 1'b0;
    assign idle = 1'b1;
    assign m_axi_arid = `CPO_BIST_AXI_ID;
    assign m_axi_araddr = {`CPO_BIST_ADDR_W{1'b0}};
    assign m_axi_arlen = {`CPO_BIST_LEN_W{1'b0}};
    assign m_axi_arsize = 3'd4;
    assign m_axi_arburst = 2'b01;
    assign m_axi_arlock = 1'b0;
    assign m_axi_arcache = `CPO_BIST_ARCACHE;
    assign m_axi_arprot = `CPO_BIST_ARPROT;
    assign m_axi_arvalid = 1'b0;
    assign m_axi_rready = 1'b0;

endmodule
