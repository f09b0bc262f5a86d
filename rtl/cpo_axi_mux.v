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
    // AWs shown to the gate whose W burst has not left, at most the order queue plus two bursts
    // whose last beat waits in the W slice
    localparam AHEAD_W = $clog2(ORDER_DEPTH + 2 + 1);
    localparam A_W = `CPO_FID_W + `CPO_ADDR_W + `CPO_LEN_W + `CPO_SIZE_W + `CPO_BURST_W + 1 +
        `CPO_CACHE_W + `CPO_PROT_W;
    localparam W_W = `CPO_DATA_W + `CPO_STRB_W + 1;
    localparam B_W = `CPO_FID_W + `CPO_RESP_W;
    localparam R_W = `CPO_FID_W + `CPO_DATA_W + `CPO_RESP_W + 1;

    // Port opening and sources allowed to start a transfer
    reg open_reg;
    wire [1:0] admit;

    // Address-write arbitration
    reg aw_hold_reg;
    reg aw_hold_source_reg;
    reg aw_last_reg;
    wire [1:0] aw_request;
    wire aw_source;
    wire aw_new;
    wire aw_valid;
    wire aw_ready;
    wire aw_fire;
    wire [A_W-1:0] aw_data;

    // Write-data order
    wire order_in_ready;
    wire order_valid;
    wire order_source;
    wire order_pop;
    wire order_push;
    wire order_bypass;
    wire w_head_valid;
    wire w_source;
    // The queue's own full flag throttles AW, so its level is left unread
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ORDER_LEVEL_W-1:0] order_level;
    /* verilator lint_on UNUSEDSIGNAL */
    wire w_valid;
    wire w_ready;
    wire w_fire;
    wire [W_W-1:0] w_data;
    reg aw_waiting_reg;
    reg [AHEAD_W-1:0] aw_ahead_reg;
    wire aw_shown;
    wire w_done;
    wire w_out_valid;
    wire w_out_open;

    // Address-read arbitration
    reg ar_hold_reg;
    reg ar_hold_source_reg;
    reg ar_last_reg;
    wire [1:0] ar_request;
    wire ar_source;
    wire ar_valid;
    wire ar_ready;
    wire ar_fire;
    wire [A_W-1:0] ar_data;

    // Response routing
    wire b_valid;
    wire b_ready;
    wire [B_W-1:0] b_data;
    wire [`CPO_FID_W-1:0] b_id;
    wire b_source;
    wire r_valid;
    wire r_ready;
    wire [R_W-1:0] r_data;
    wire [`CPO_FID_W-1:0] r_id;
    wire r_source;

    // Open the ports one cycle after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else begin
            open_reg <= 1'b1;
        end
    end

    // Admit only the primary in lock and nothing before the ports open
    assign admit = open_reg ? (lock_active ? 2'b01 : 2'b11) : 2'b00;

    // Pick an AW source
    // A presented AW keeps its source until accepted, whatever the mode, because
    // AXI forbids withdrawing a valid.
    assign aw_request = s_axi_awvalid & admit;
    assign aw_source = aw_hold_reg ? aw_hold_source_reg :
        (aw_request == 2'b11) ? !aw_last_reg : aw_request[1];
    assign aw_new = !aw_hold_reg && aw_request[aw_source] && order_in_ready;
    assign aw_valid = aw_hold_reg || aw_new;
    assign aw_fire = aw_valid && aw_ready;
    assign s_axi_awready[0] = aw_fire && !aw_source;
    assign s_axi_awready[1] = aw_fire && aw_source;

    // Select the AW payload
    assign aw_data = {
        aw_source,
        s_axi_awid[aw_source*`CPO_ID_W+:`CPO_ID_W],
        s_axi_awaddr[aw_source*`CPO_ADDR_W+:`CPO_ADDR_W],
        s_axi_awlen[aw_source*`CPO_LEN_W+:`CPO_LEN_W],
        s_axi_awsize[aw_source*`CPO_SIZE_W+:`CPO_SIZE_W],
        s_axi_awburst[aw_source*`CPO_BURST_W+:`CPO_BURST_W],
        s_axi_awlock[aw_source],
        s_axi_awcache[aw_source*`CPO_CACHE_W+:`CPO_CACHE_W],
        s_axi_awprot[aw_source*`CPO_PROT_W+:`CPO_PROT_W]
    };

    // Track AW arbitration
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_hold_reg <= 1'b0;
            aw_hold_source_reg <= 1'b0;
            aw_last_reg <= 1'b1;
        end else begin
            aw_hold_reg <= aw_valid && !aw_ready;
            aw_hold_source_reg <= aw_source;
            if (aw_fire) begin
                aw_last_reg <= aw_source;
            end
        end
    end

    // Register the AW output
    // Every channel leaves through a slice, so no ready of the gate reaches the replicator's
    // slices in the same cycle.
    cpo_axi_slice #(
        .WIDTH(A_W)
    ) u_aw_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(aw_valid),
        .s_ready(aw_ready),
        .s_data(aw_data),
        .m_valid(m_axi_awvalid),
        .m_ready(m_axi_awready),
        .m_data({
            m_axi_awid,
            m_axi_awaddr,
            m_axi_awlen,
            m_axi_awsize,
            m_axi_awburst,
            m_axi_awlock,
            m_axi_awcache,
            m_axi_awprot
        })
    );

    // Queue the W source when an AW is first presented
    // The source is pushed before AWREADY so that W never waits on the address
    // handshake, as AXI requires of a master.
    // Skip the queue when it is empty and the burst's only beat leaves with its AW
    assign order_push = aw_new && !(order_bypass && w_fire && s_axi_wlast[aw_source]);

    cpo_fifo #(
        .WIDTH(1),
        .DEPTH(ORDER_DEPTH)
    ) u_order (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(order_push),
        .in_ready(order_in_ready),
        .in_data(aw_source),
        .out_valid(order_valid),
        .out_ready(order_pop),
        .out_data(order_source),
        .level(order_level)
    );

    // Pass W from the source at the head of the order queue
    // With the queue empty, a primary AW presented in this cycle is the head, so a burst that
    // starts after an idle spell loses no cycle to the queue's register. The bypass is kept to
    // the primary, the only source in lock mode, so that the W data select stays a flop.
    assign order_bypass = !order_valid && aw_new && !aw_source;
    assign w_head_valid = order_valid || order_bypass;
    assign w_source = order_valid && order_source;
    assign w_valid = w_head_valid && s_axi_wvalid[w_source];
    assign w_fire = w_valid && w_ready;
    assign order_pop = order_valid && w_fire && s_axi_wlast[w_source];
    assign s_axi_wready[0] = w_head_valid && !w_source && w_ready;
    assign s_axi_wready[1] = w_head_valid && w_source && w_ready;
    assign w_data = {
        s_axi_wdata[w_source*`CPO_DATA_W+:`CPO_DATA_W],
        s_axi_wstrb[w_source*`CPO_STRB_W+:`CPO_STRB_W],
        s_axi_wlast[w_source]
    };

    cpo_axi_slice #(
        .WIDTH(W_W)
    ) u_w_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(w_valid),
        .s_ready(w_ready),
        .s_data(w_data),
        .m_valid(w_out_valid),
        .m_ready(m_axi_wready && w_out_open),
        .m_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
    );

    // Hold W at the gate until its AW has been shown there
    // The AW slice can stall behind the gate while W beats still flow, and the gate must never
    // see a W beat ahead of its address.
    assign aw_shown = m_axi_awvalid && !aw_waiting_reg;
    assign w_done = m_axi_wvalid && m_axi_wready && m_axi_wlast;
    assign w_out_open = (aw_ahead_reg != {AHEAD_W{1'b0}}) || aw_shown;
    assign m_axi_wvalid = w_out_valid && w_out_open;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_waiting_reg <= 1'b0;
            aw_ahead_reg   <= {AHEAD_W{1'b0}};
        end else begin
            aw_waiting_reg <= m_axi_awvalid && !m_axi_awready;
            if (aw_shown && !w_done) begin
                aw_ahead_reg <= aw_ahead_reg + 1'b1;
            end else if (w_done && !aw_shown) begin
                aw_ahead_reg <= aw_ahead_reg - 1'b1;
            end
        end
    end

    // Pick an AR source
    assign ar_request = s_axi_arvalid & admit;
    assign ar_source = ar_hold_reg ? ar_hold_source_reg :
        (ar_request == 2'b11) ? !ar_last_reg : ar_request[1];
    assign ar_valid = ar_hold_reg || ar_request[ar_source];
    assign ar_fire = ar_valid && ar_ready;
    assign s_axi_arready[0] = ar_fire && !ar_source;
    assign s_axi_arready[1] = ar_fire && ar_source;

    // Select the AR payload
    assign ar_data = {
        ar_source,
        s_axi_arid[ar_source*`CPO_ID_W+:`CPO_ID_W],
        s_axi_araddr[ar_source*`CPO_ADDR_W+:`CPO_ADDR_W],
        s_axi_arlen[ar_source*`CPO_LEN_W+:`CPO_LEN_W],
        s_axi_arsize[ar_source*`CPO_SIZE_W+:`CPO_SIZE_W],
        s_axi_arburst[ar_source*`CPO_BURST_W+:`CPO_BURST_W],
        s_axi_arlock[ar_source],
        s_axi_arcache[ar_source*`CPO_CACHE_W+:`CPO_CACHE_W],
        s_axi_arprot[ar_source*`CPO_PROT_W+:`CPO_PROT_W]
    };

    // Track AR arbitration
    always @(posedge clk) begin
        if (!rst_n) begin
            ar_hold_reg <= 1'b0;
            ar_hold_source_reg <= 1'b0;
            ar_last_reg <= 1'b1;
        end else begin
            ar_hold_reg <= ar_valid && !ar_ready;
            ar_hold_source_reg <= ar_source;
            if (ar_fire) begin
                ar_last_reg <= ar_source;
            end
        end
    end

    // Register the AR output
    cpo_axi_slice #(
        .WIDTH(A_W)
    ) u_ar_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(ar_valid),
        .s_ready(ar_ready),
        .s_data(ar_data),
        .m_valid(m_axi_arvalid),
        .m_ready(m_axi_arready),
        .m_data({
            m_axi_arid,
            m_axi_araddr,
            m_axi_arlen,
            m_axi_arsize,
            m_axi_arburst,
            m_axi_arlock,
            m_axi_arcache,
            m_axi_arprot
        })
    );

    // Register the B input
    cpo_axi_slice #(
        .WIDTH(B_W)
    ) u_b_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(m_axi_bvalid),
        .s_ready(m_axi_bready),
        .s_data({m_axi_bid, m_axi_bresp}),
        .m_valid(b_valid),
        .m_ready(b_ready),
        .m_data(b_data)
    );

    // Route B by the ID MSB
    // A response for a source that is not admitted is held, not dropped, so a
    // stray answer stalls the channel and the drain timeout reports it.
    assign b_id = b_data[`CPO_RESP_W+:`CPO_FID_W];
    assign b_source = b_id[SOURCE_BIT];
    assign s_axi_bvalid[0] = b_valid && !b_source && admit[0];
    assign s_axi_bvalid[1] = b_valid && b_source && admit[1];
    assign b_ready = s_axi_bready[b_source] && admit[b_source];
    assign s_axi_bid = {2{b_id[`CPO_ID_W-1:0]}};
    assign s_axi_bresp = {2{b_data[`CPO_RESP_W-1:0]}};

    // Register the R input
    cpo_axi_slice #(
        .WIDTH(R_W)
    ) u_r_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(m_axi_rvalid),
        .s_ready(m_axi_rready),
        .s_data({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
        .m_valid(r_valid),
        .m_ready(r_ready),
        .m_data(r_data)
    );

    // Route R by the ID MSB
    assign r_id = r_data[R_W-1-:`CPO_FID_W];
    assign r_source = r_id[SOURCE_BIT];
    assign s_axi_rvalid[0] = r_valid && !r_source && admit[0];
    assign s_axi_rvalid[1] = r_valid && r_source && admit[1];
    assign r_ready = s_axi_rready[r_source] && admit[r_source];
    assign s_axi_rid = {2{r_id[`CPO_ID_W-1:0]}};
    assign s_axi_rdata = {2{r_data[`CPO_RESP_W+1+:`CPO_DATA_W]}};
    assign s_axi_rresp = {2{r_data[1+:`CPO_RESP_W]}};
    assign s_axi_rlast = {2{r_data[0]}};

endmodule
