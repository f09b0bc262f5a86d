// Pair AXI multiplexer checks

`include "cpo_defs.vh"

module cpo_axi_mux_sva (
    input logic clk,
    input logic rst_n,
    input logic lock_active,
    input logic [2*`CPO_ID_W-1:0] s_axi_awid,
    input logic [2*`CPO_ADDR_W-1:0] s_axi_awaddr,
    input logic [2*`CPO_LEN_W-1:0] s_axi_awlen,
    input logic [2*`CPO_SIZE_W-1:0] s_axi_awsize,
    input logic [2*`CPO_BURST_W-1:0] s_axi_awburst,
    input logic [1:0] s_axi_awlock,
    input logic [2*`CPO_CACHE_W-1:0] s_axi_awcache,
    input logic [2*`CPO_PROT_W-1:0] s_axi_awprot,
    input logic [1:0] s_axi_awvalid,
    input logic [1:0] s_axi_awready,
    input logic [2*`CPO_DATA_W-1:0] s_axi_wdata,
    input logic [2*`CPO_STRB_W-1:0] s_axi_wstrb,
    input logic [1:0] s_axi_wlast,
    input logic [1:0] s_axi_wvalid,
    input logic [1:0] s_axi_wready,
    input logic [2*`CPO_ID_W-1:0] s_axi_bid,
    input logic [2*`CPO_RESP_W-1:0] s_axi_bresp,
    input logic [1:0] s_axi_bvalid,
    input logic [1:0] s_axi_bready,
    input logic [2*`CPO_ID_W-1:0] s_axi_arid,
    input logic [2*`CPO_ADDR_W-1:0] s_axi_araddr,
    input logic [2*`CPO_LEN_W-1:0] s_axi_arlen,
    input logic [2*`CPO_SIZE_W-1:0] s_axi_arsize,
    input logic [2*`CPO_BURST_W-1:0] s_axi_arburst,
    input logic [1:0] s_axi_arlock,
    input logic [2*`CPO_CACHE_W-1:0] s_axi_arcache,
    input logic [2*`CPO_PROT_W-1:0] s_axi_arprot,
    input logic [1:0] s_axi_arvalid,
    input logic [1:0] s_axi_arready,
    input logic [2*`CPO_ID_W-1:0] s_axi_rid,
    input logic [2*`CPO_DATA_W-1:0] s_axi_rdata,
    input logic [2*`CPO_RESP_W-1:0] s_axi_rresp,
    input logic [1:0] s_axi_rlast,
    input logic [1:0] s_axi_rvalid,
    input logic [1:0] s_axi_rready,
    input logic [`CPO_FID_W-1:0] m_axi_awid,
    input logic [`CPO_ADDR_W-1:0] m_axi_awaddr,
    input logic [`CPO_LEN_W-1:0] m_axi_awlen,
    input logic [`CPO_SIZE_W-1:0] m_axi_awsize,
    input logic [`CPO_BURST_W-1:0] m_axi_awburst,
    input logic m_axi_awlock,
    input logic [`CPO_CACHE_W-1:0] m_axi_awcache,
    input logic [`CPO_PROT_W-1:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`CPO_DATA_W-1:0] m_axi_wdata,
    input logic [`CPO_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [`CPO_FID_W-1:0] m_axi_bid,
    input logic [`CPO_RESP_W-1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [`CPO_FID_W-1:0] m_axi_arid,
    input logic [`CPO_ADDR_W-1:0] m_axi_araddr,
    input logic [`CPO_LEN_W-1:0] m_axi_arlen,
    input logic [`CPO_SIZE_W-1:0] m_axi_arsize,
    input logic [`CPO_BURST_W-1:0] m_axi_arburst,
    input logic m_axi_arlock,
    input logic [`CPO_CACHE_W-1:0] m_axi_arcache,
    input logic [`CPO_PROT_W-1:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`CPO_FID_W-1:0] m_axi_rid,
    input logic [`CPO_DATA_W-1:0] m_axi_rdata,
    input logic [`CPO_RESP_W-1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic aw_hold_reg,
    input logic aw_hold_source_reg,
    input logic ar_hold_reg,
    input logic ar_hold_source_reg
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

    localparam int SOURCE_BIT = `CPO_FID_W - 1;
    localparam int ADDRESS_W = `CPO_FID_W + `CPO_ADDR_W + `CPO_LEN_W + `CPO_SIZE_W +
        `CPO_BURST_W + 1 + `CPO_CACHE_W + `CPO_PROT_W;
    localparam int WRITE_W = 1 + `CPO_DATA_W + `CPO_STRB_W + 1;
    localparam int RESPONSE_W = `CPO_ID_W + `CPO_RESP_W;
    localparam int READ_W = `CPO_ID_W + `CPO_DATA_W + `CPO_RESP_W + 1;

    logic aw_fire;
    logic ar_fire;
    logic w_fire;
    logic aw_source;
    logic aw_first;
    logic aw_pending_reg;
    logic w_order_queue[$];
    logic [1:0] aw_skipped_reg[2];
    logic [1:0] ar_skipped_reg[2];

    // Beats as taken from the cores, tagged with their source
    logic [ADDRESS_W-1:0] aw_taken[2];
    logic [ADDRESS_W-1:0] ar_taken[2];
    logic [WRITE_W-1:0] w_taken[2];
    logic [ADDRESS_W-1:0] aw_model_queue[$];
    logic [ADDRESS_W-1:0] ar_model_queue[$];
    logic [WRITE_W-1:0] w_model_queue[$];
    logic w_source_queue[$];

    assign aw_fire = m_axi_awvalid && m_axi_awready;
    assign ar_fire = m_axi_arvalid && m_axi_arready;
    assign w_fire = m_axi_wvalid && m_axi_wready;
    assign aw_source = m_axi_awid[SOURCE_BIT];
    assign aw_first = m_axi_awvalid && !aw_pending_reg;

    // Tag each core-side beat with its source
    for (genvar source = 0; source < 2; source++) begin : g_taken
        assign aw_taken[source] = {
            source == 1,
            s_axi_awid[source*`CPO_ID_W+:`CPO_ID_W],
            s_axi_awaddr[source*`CPO_ADDR_W+:`CPO_ADDR_W],
            s_axi_awlen[source*`CPO_LEN_W+:`CPO_LEN_W],
            s_axi_awsize[source*`CPO_SIZE_W+:`CPO_SIZE_W],
            s_axi_awburst[source*`CPO_BURST_W+:`CPO_BURST_W],
            s_axi_awlock[source],
            s_axi_awcache[source*`CPO_CACHE_W+:`CPO_CACHE_W],
            s_axi_awprot[source*`CPO_PROT_W+:`CPO_PROT_W]
        };
        assign ar_taken[source] = {
            source == 1,
            s_axi_arid[source*`CPO_ID_W+:`CPO_ID_W],
            s_axi_araddr[source*`CPO_ADDR_W+:`CPO_ADDR_W],
            s_axi_arlen[source*`CPO_LEN_W+:`CPO_LEN_W],
            s_axi_arsize[source*`CPO_SIZE_W+:`CPO_SIZE_W],
            s_axi_arburst[source*`CPO_BURST_W+:`CPO_BURST_W],
            s_axi_arlock[source],
            s_axi_arcache[source*`CPO_CACHE_W+:`CPO_CACHE_W],
            s_axi_arprot[source*`CPO_PROT_W+:`CPO_PROT_W]
        };
        assign w_taken[source] = {
            source == 1,
            s_axi_wdata[source*`CPO_DATA_W+:`CPO_DATA_W],
            s_axi_wstrb[source*`CPO_STRB_W+:`CPO_STRB_W],
            s_axi_wlast[source]
        };
    end

    // Mirror the beats held in the mux's slices
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_model_queue.delete();
            ar_model_queue.delete();
            w_model_queue.delete();
            w_source_queue.delete();
        end else begin
            if (aw_fire && aw_model_queue.size() != 0) begin
                void'(aw_model_queue.pop_front());
            end
            if (ar_fire && ar_model_queue.size() != 0) begin
                void'(ar_model_queue.pop_front());
            end
            if (w_fire && w_model_queue.size() != 0) begin
                void'(w_model_queue.pop_front());
            end
            if (w_fire && m_axi_wlast && w_source_queue.size() != 0) begin
                void'(w_source_queue.pop_front());
            end
            for (int source = 0; source < 2; source++) begin
                if (s_axi_awvalid[source] && s_axi_awready[source]) begin
                    aw_model_queue.push_back(aw_taken[source]);
                    w_source_queue.push_back(source == 1);
                end
                if (s_axi_arvalid[source] && s_axi_arready[source]) begin
                    ar_model_queue.push_back(ar_taken[source]);
                end
                if (s_axi_wvalid[source] && s_axi_wready[source]) begin
                    w_model_queue.push_back(w_taken[source]);
                end
            end
        end
    end

    // Record the W order as each AW is first presented
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_pending_reg <= 1'b0;
            w_order_queue.delete();
        end else begin
            aw_pending_reg <= m_axi_awvalid && !m_axi_awready;
            if (w_fire && m_axi_wlast && w_order_queue.size() != 0) begin
                void'(w_order_queue.pop_front());
            end
            if (aw_first) begin
                w_order_queue.push_back(aw_source);
            end
        end
    end

    // Count grants that pass a waiting source
    always @(posedge clk) begin
        if (!rst_n || lock_active) begin
            aw_skipped_reg[0] <= 2'd0;
            aw_skipped_reg[1] <= 2'd0;
            ar_skipped_reg[0] <= 2'd0;
            ar_skipped_reg[1] <= 2'd0;
        end else begin
            for (int source = 0; source < 2; source++) begin
                if (s_axi_awready[source]) begin
                    aw_skipped_reg[source] <= 2'd0;
                end else if ((|s_axi_awready) && s_axi_awvalid[source] && aw_skipped_reg[source] != 2'd3) begin
                    aw_skipped_reg[source] <= aw_skipped_reg[source] + 2'd1;
                end
                if (s_axi_arready[source]) begin
                    ar_skipped_reg[source] <= 2'd0;
                end else if ((|s_axi_arready) && s_axi_arvalid[source] && ar_skipped_reg[source] != 2'd3) begin
                    ar_skipped_reg[source] <= ar_skipped_reg[source] + 2'd1;
                end
            end
        end
    end

    // Check the master side obeys AXI
    a_m_aw_held :
    assert property (disable iff ($sampled(reset_recent)) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
             m_axi_awlock, m_axi_awcache, m_axi_awprot}
    ));

    a_m_w_held :
    assert property (disable iff ($sampled(reset_recent)) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
    ));

    a_m_ar_held :
    assert property (disable iff ($sampled(reset_recent)) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
        {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
             m_axi_arlock, m_axi_arcache, m_axi_arprot}
    ));

    // Check the source side obeys AXI
    for (genvar source = 0; source < 2; source++) begin : g_source
        a_s_aw_held :
        assert property (disable iff ($sampled(reset_recent))  s_axi_awvalid[source] && !s_axi_awready[source] |=> s_axi_awvalid[source] && $stable(
            {s_axi_awid[source*`CPO_ID_W+:`CPO_ID_W], s_axi_awaddr[source*`CPO_ADDR_W+:`CPO_ADDR_W]}
        ));

        a_s_w_held :
        assert property (disable iff ($sampled(reset_recent))  s_axi_wvalid[source] && !s_axi_wready[source] |=> s_axi_wvalid[source] && $stable(
            {s_axi_wdata[source*`CPO_DATA_W+:`CPO_DATA_W],
                 s_axi_wstrb[source*`CPO_STRB_W+:`CPO_STRB_W], s_axi_wlast[source]}
        ));

        a_s_ar_held :
        assert property (disable iff ($sampled(reset_recent))  s_axi_arvalid[source] && !s_axi_arready[source] |=> s_axi_arvalid[source] && $stable(
            {s_axi_arid[source*`CPO_ID_W+:`CPO_ID_W], s_axi_araddr[source*`CPO_ADDR_W+:`CPO_ADDR_W]}
        ));

        a_s_b_held :
        assert property (disable iff ($sampled(reset_recent))  s_axi_bvalid[source] && !s_axi_bready[source] |=> s_axi_bvalid[source] && $stable(
            {s_axi_bid[source*`CPO_ID_W+:`CPO_ID_W], s_axi_bresp[source*`CPO_RESP_W+:`CPO_RESP_W]}
        ));

        a_s_r_held :
        assert property (disable iff ($sampled(reset_recent))  s_axi_rvalid[source] && !s_axi_rready[source] |=> s_axi_rvalid[source] && $stable(
            {s_axi_rid[source*`CPO_ID_W+:`CPO_ID_W],
                 s_axi_rdata[source*`CPO_DATA_W+:`CPO_DATA_W],
                 s_axi_rresp[source*`CPO_RESP_W+:`CPO_RESP_W], s_axi_rlast[source]}
        ));

        // Check round robin lets a waiting source in after one other grant
        a_aw_fair :
        assert property (aw_skipped_reg[source] <= 2'd1);

        a_ar_fair :
        assert property (ar_skipped_reg[source] <= 2'd1);
    end

    // Check each address leaves in order with its source in the ID
    // Compare with case equality, because bits that a core leaves undefined must pass unchanged.
    a_aw_source :
    assert property (aw_fire |-> aw_model_queue.size() != 0 && aw_model_queue[0] === {
        m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
            m_axi_awlock, m_axi_awcache, m_axi_awprot});

    a_ar_source :
    assert property (ar_fire |-> ar_model_queue.size() != 0 && ar_model_queue[0] === {
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
            m_axi_arlock, m_axi_arcache, m_axi_arprot});

    a_aw_ready_one_hot :
    assert property (s_axi_awready != 2'b11);

    a_ar_ready_one_hot :
    assert property (s_axi_arready != 2'b11);

    // Check W follows the AW order, leaving no earlier than its AW is first shown
    a_w_has_order :
    assert property (w_fire |-> w_order_queue.size() != 0 || aw_first);

    a_w_order :
    assert property ( w_fire |-> w_model_queue.size() != 0 && w_source_queue.size() != 0 &&
        w_model_queue[0] === {w_source_queue[0], m_axi_wdata, m_axi_wstrb, m_axi_wlast});

    a_w_ready_one_hot :
    assert property (s_axi_wready != 2'b11);

    // Check responses return to the source named by the ID
    for (genvar source = 0; source < 2; source++) begin : g_route
        logic [RESPONSE_W-1:0] b_model_queue[$];
        logic [READ_W-1:0] r_model_queue[$];

        // Mirror the responses held for this source
        always @(posedge clk) begin
            if (!rst_n) begin
                b_model_queue.delete();
                r_model_queue.delete();
            end else begin
                if (s_axi_bvalid[source] && s_axi_bready[source] && b_model_queue.size() != 0) begin
                    void'(b_model_queue.pop_front());
                end
                if (s_axi_rvalid[source] && s_axi_rready[source] && r_model_queue.size() != 0) begin
                    void'(r_model_queue.pop_front());
                end
                if (m_axi_bvalid && m_axi_bready && m_axi_bid[SOURCE_BIT] == (source == 1)) begin
                    b_model_queue.push_back({m_axi_bid[`CPO_ID_W-1:0], m_axi_bresp});
                end
                if (m_axi_rvalid && m_axi_rready && m_axi_rid[SOURCE_BIT] == (source == 1)) begin
                    r_model_queue.push_back({m_axi_rid[`CPO_ID_W-1:0], m_axi_rdata, m_axi_rresp,
                                             m_axi_rlast});
                end
            end
        end

        a_b_route :
        assert property ( s_axi_bvalid[source] && s_axi_bready[source] |->
            b_model_queue.size() != 0 && b_model_queue[0] === {
            s_axi_bid[source*`CPO_ID_W+:`CPO_ID_W], s_axi_bresp[source*`CPO_RESP_W+:`CPO_RESP_W]});

        a_r_route :
        assert property ( s_axi_rvalid[source] && s_axi_rready[source] |->
            r_model_queue.size() != 0 && r_model_queue[0] === {
            s_axi_rid[source*`CPO_ID_W+:`CPO_ID_W], s_axi_rdata[source*`CPO_DATA_W+:`CPO_DATA_W],
                s_axi_rresp[source*`CPO_RESP_W+:`CPO_RESP_W], s_axi_rlast[source]});
    end

    // Check lock admits the primary alone
    a_lock_no_aw :
    assert property (lock_active && !(aw_hold_reg && aw_hold_source_reg) |-> !s_axi_awready[1]);

    a_lock_no_ar :
    assert property (lock_active && !(ar_hold_reg && ar_hold_source_reg) |-> !s_axi_arready[1]);

    a_lock_no_response :
    assert property (lock_active |-> !s_axi_bvalid[1] && !s_axi_rvalid[1]);

    a_lock_no_stray :
    assert property ( lock_active |-> !(m_axi_bvalid && m_axi_bid[SOURCE_BIT]) &&
        !(m_axi_rvalid && m_axi_rid[SOURCE_BIT]));

    // Check nothing is accepted in reset
    a_reset_closed :
    assert property (disable iff (1'b0)
        !rst_n |=> s_axi_awready == 2'b00 && s_axi_wready == 2'b00 &&
            s_axi_arready == 2'b00 && s_axi_bvalid == 2'b00 && s_axi_rvalid == 2'b00);

    c_aw_back_to_back :
    cover property (s_axi_awready[0] [* 4]);

    c_w_back_to_back :
    cover property (s_axi_wready[0] [* 4]);

    c_ar_back_to_back :
    cover property (s_axi_arready[1] [* 4]);

    c_aw_alternate :
    cover property (s_axi_awready[0] ##1 s_axi_awready[1] ##1 s_axi_awready[0]);

    c_w_before_aw_ready :
    cover property (m_axi_awvalid && !m_axi_awready && w_fire);

endmodule

bind cpo_axi_mux cpo_axi_mux_sva u_axi_mux_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lock_active(lock_active),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awlock(s_axi_awlock),
    .s_axi_awcache(s_axi_awcache),
    .s_axi_awprot(s_axi_awprot),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arlock(s_axi_arlock),
    .s_axi_arcache(s_axi_arcache),
    .s_axi_arprot(s_axi_arprot),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .aw_hold_reg(aw_hold_reg),
    .aw_hold_source_reg(aw_hold_source_reg),
    .ar_hold_reg(ar_hold_reg),
    .ar_hold_source_reg(ar_hold_source_reg)
);
