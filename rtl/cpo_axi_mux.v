// Pair AXI port multiplexer

`include "cpo_defs.vh"

module cpo_axi_mux (
    input wire clk,
    input wire rst_n,
    input wire lock_active,

    // Replicator-side AXI4 slave ports, index 0 is the primary
    input wire [2*`CPO_ID_W-1:0] s_axi_awid,
    input wire [2*`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [2*`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [2*`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [2*`CPO_BURST_W-1:0] s_axi_awburst,
    input wire [2-1:0] s_axi_awlock,
    input wire [2*`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [2*`CPO_PROT_W-1:0] s_axi_awprot,
    input wire [2-1:0] s_axi_awvalid,
    output wire [2-1:0] s_axi_awready,
    input wire [2*`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [2*`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire [2-1:0] s_axi_wlast,
    input wire [2-1:0] s_axi_wvalid,
    output wire [2-1:0] s_axi_wready,
    output wire [2*`CPO_ID_W-1:0] s_axi_bid,
    output wire [2*`CPO_RESP_W-1:0] s_axi_bresp,
    output wire [2-1:0] s_axi_bvalid,
    input wire [2-1:0] s_axi_bready,
    input wire [2*`CPO_ID_W-1:0] s_axi_arid,
    input wire [2*`CPO_ADDR_W-1:0] s_axi_araddr,
    input wire [2*`CPO_LEN_W-1:0] s_axi_arlen,
    input wire [2*`CPO_SIZE_W-1:0] s_axi_arsize,
    input wire [2*`CPO_BURST_W-1:0] s_axi_arburst,
    input wire [2-1:0] s_axi_arlock,
    input wire [2*`CPO_CACHE_W-1:0] s_axi_arcache,
    input wire [2*`CPO_PROT_W-1:0] s_axi_arprot,
    input wire [2-1:0] s_axi_arvalid,
    output wire [2-1:0] s_axi_arready,
    output wire [2*`CPO_ID_W-1:0] s_axi_rid,
    output wire [2*`CPO_DATA_W-1:0] s_axi_rdata,
    output wire [2*`CPO_RESP_W-1:0] s_axi_rresp,
    output wire [2-1:0] s_axi_rlast,
    output wire [2-1:0] s_axi_rvalid,
    input wire [2-1:0] s_axi_rready,

    // Gate-side AXI4 master port
    output wire [`CPO_FID_W-1:0] m_axi_awid,
    output wire [`CPO_ADDR_W-1:0] m_axi_awaddr,
    output wire [`CPO_LEN_W-1:0] m_axi_awlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_awsize,
    output wire [`CPO_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_awcache,
    output wire [`CPO_PROT_W-1:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`CPO_DATA_W-1:0] m_axi_wdata,
    output wire [`CPO_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`CPO_FID_W-1:0] m_axi_bid,
    input wire [`CPO_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`CPO_FID_W-1:0] m_axi_arid,
    output wire [`CPO_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_LEN_W-1:0] m_axi_arlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_arsize,
    output wire [`CPO_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_arcache,
    output wire [`CPO_PROT_W-1:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`CPO_FID_W-1:0] m_axi_rid,
    input wire [`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [`CPO_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

    localparam ORDER_DEPTH = 4;
    localparam ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
    localparam SOURCE_BIT = `CPO_FID_W - 1;

    // Sources allowed to start a transfer
    wire [1:0] admit;

    // Address-write arbitration
    reg aw_hold_reg;
    reg aw_hold_source_reg;
    reg aw_last_reg;
    wire [1:0] aw_request;
    wire aw_source;
    wire aw_new;
    wire aw_fire;

    // Write-data order
    wire order_in_ready;
    wire order_valid;
    wire order_source;
    wire order_pop;
    // The queue's own full flag throttles AW, so its level is left unread
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ORDER_LEVEL_W-1:0] order_level;
    /* verilator lint_on UNUSEDSIGNAL */
    wire w_fire;

    // Address-read arbitration
    reg ar_hold_reg;
    reg ar_hold_source_reg;
    reg ar_last_reg;
    wire [1:0] ar_request;
    wire ar_source;
    wire ar_fire;

    // Response routing
    wire b_source;
    wire r_source;

    // Admit only the primary in lock and nothing in reset
    // Every valid and ready is also gated by the reset, because the state flops
    // only clear at the end of the first reset cycle.
    assign admit = rst_n ? (lock_active ? 2'b01 : 2'b11) : 2'b00;

    // Pick an AW source
    // A presented AW keeps its source until accepted, whatever the mode, because
    // AXI forbids withdrawing a valid.
    assign aw_request = s_axi_awvalid & admit;
    assign aw_source = aw_hold_reg ? aw_hold_source_reg :
        (aw_request == 2'b11) ? !aw_last_reg : aw_request[1];
    assign aw_new = !aw_hold_reg && aw_request[aw_source] && order_in_ready;
    assign m_axi_awvalid = rst_n && (aw_hold_reg || aw_new);
    assign aw_fire = m_axi_awvalid && m_axi_awready;
    assign s_axi_awready[0] = aw_fire && !aw_source;
    assign s_axi_awready[1] = aw_fire && aw_source;

    // Forward the AW payload
    assign m_axi_awid = {aw_source, s_axi_awid[aw_source*`CPO_ID_W+:`CPO_ID_W]};
    assign m_axi_awaddr = s_axi_awaddr[aw_source*`CPO_ADDR_W+:`CPO_ADDR_W];
    assign m_axi_awlen = s_axi_awlen[aw_source*`CPO_LEN_W+:`CPO_LEN_W];
    assign m_axi_awsize = s_axi_awsize[aw_source*`CPO_SIZE_W+:`CPO_SIZE_W];
    assign m_axi_awburst = s_axi_awburst[aw_source*`CPO_BURST_W+:`CPO_BURST_W];
    assign m_axi_awlock = s_axi_awlock[aw_source];
    assign m_axi_awcache = s_axi_awcache[aw_source*`CPO_CACHE_W+:`CPO_CACHE_W];
    assign m_axi_awprot = s_axi_awprot[aw_source*`CPO_PROT_W+:`CPO_PROT_W];

    // Track AW arbitration
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_hold_reg <= 1'b0;
            aw_hold_source_reg <= 1'b0;
            aw_last_reg <= 1'b1;
        end else begin
            aw_hold_reg <= m_axi_awvalid && !m_axi_awready;
            aw_hold_source_reg <= aw_source;
            if (aw_fire) begin
                aw_last_reg <= aw_source;
            end
        end
    end

    // Queue the W source when an AW is first presented
    // The source is pushed before AWREADY so that W never waits on the address
    // handshake, as AXI requires of a master.
    cpo_fifo #(
        .WIDTH(1),
        .DEPTH(ORDER_DEPTH)
    ) u_order (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(aw_new),
        .in_ready(order_in_ready),
        .in_data(aw_source),
        .out_valid(order_valid),
        .out_ready(order_pop),
        .out_data(order_source),
        .level(order_level)
    );

    // Pass W from the source at the head of the order queue
    assign m_axi_wvalid = rst_n && order_valid && s_axi_wvalid[order_source];
    assign w_fire = m_axi_wvalid && m_axi_wready;
    assign order_pop = w_fire && m_axi_wlast;
    assign s_axi_wready[0] = rst_n && order_valid && !order_source && m_axi_wready;
    assign s_axi_wready[1] = rst_n && order_valid && order_source && m_axi_wready;
    assign m_axi_wdata = s_axi_wdata[order_source*`CPO_DATA_W+:`CPO_DATA_W];
    assign m_axi_wstrb = s_axi_wstrb[order_source*`CPO_STRB_W+:`CPO_STRB_W];
    assign m_axi_wlast = s_axi_wlast[order_source];

    // Pick an AR source
    assign ar_request = s_axi_arvalid & admit;
    assign ar_source = ar_hold_reg ? ar_hold_source_reg :
        (ar_request == 2'b11) ? !ar_last_reg : ar_request[1];
    assign m_axi_arvalid = rst_n && (ar_hold_reg || ar_request[ar_source]);
    assign ar_fire = m_axi_arvalid && m_axi_arready;
    assign s_axi_arready[0] = ar_fire && !ar_source;
    assign s_axi_arready[1] = ar_fire && ar_source;

    // Forward the AR payload
    assign m_axi_arid = {ar_source, s_axi_arid[ar_source*`CPO_ID_W+:`CPO_ID_W]};
    assign m_axi_araddr = s_axi_araddr[ar_source*`CPO_ADDR_W+:`CPO_ADDR_W];
    assign m_axi_arlen = s_axi_arlen[ar_source*`CPO_LEN_W+:`CPO_LEN_W];
    assign m_axi_arsize = s_axi_arsize[ar_source*`CPO_SIZE_W+:`CPO_SIZE_W];
    assign m_axi_arburst = s_axi_arburst[ar_source*`CPO_BURST_W+:`CPO_BURST_W];
    assign m_axi_arlock = s_axi_arlock[ar_source];
    assign m_axi_arcache = s_axi_arcache[ar_source*`CPO_CACHE_W+:`CPO_CACHE_W];
    assign m_axi_arprot = s_axi_arprot[ar_source*`CPO_PROT_W+:`CPO_PROT_W];

    // Track AR arbitration
    always @(posedge clk) begin
        if (!rst_n) begin
            ar_hold_reg <= 1'b0;
            ar_hold_source_reg <= 1'b0;
            ar_last_reg <= 1'b1;
        end else begin
            ar_hold_reg <= m_axi_arvalid && !m_axi_arready;
            ar_hold_source_reg <= ar_source;
            if (ar_fire) begin
                ar_last_reg <= ar_source;
            end
        end
    end

    // Route B by the ID MSB
    // A response for a source that is not admitted is held, not dropped, so a
    // stray answer stalls the channel and the drain timeout reports it.
    assign b_source = m_axi_bid[SOURCE_BIT];
    assign s_axi_bvalid[0] = m_axi_bvalid && !b_source && admit[0];
    assign s_axi_bvalid[1] = m_axi_bvalid && b_source && admit[1];
    assign m_axi_bready = s_axi_bready[b_source] && admit[b_source];
    assign s_axi_bid = {2{m_axi_bid[`CPO_ID_W-1:0]}};
    assign s_axi_bresp = {2{m_axi_bresp}};

    // Route R by the ID MSB
    assign r_source = m_axi_rid[SOURCE_BIT];
    assign s_axi_rvalid[0] = m_axi_rvalid && !r_source && admit[0];
    assign s_axi_rvalid[1] = m_axi_rvalid && r_source && admit[1];
    assign m_axi_rready = s_axi_rready[r_source] && admit[r_source];
    assign s_axi_rid = {2{m_axi_rid[`CPO_ID_W-1:0]}};
    assign s_axi_rdata = {2{m_axi_rdata}};
    assign s_axi_rresp = {2{m_axi_rresp}};
    assign s_axi_rlast = {2{m_axi_rlast}};

endmodule
