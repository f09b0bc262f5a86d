// Offline handshake checks at the block's ports

`include "cpo_defs.vh"

module cpo_offline_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] offline_req,
    input logic [3:0] offline_ack,
    input logic [3:0] offline_deny,
    input logic [3:0] core_drain_req,
    input logic [3:0] core_drain_ack,
    input logic [3:0] core_flush_req,
    input logic [3:0] core_flush_ack,
    input logic [3:0] core_st_valid,
    input logic [3:0] s_axi_awready,
    input logic [3:0] s_axi_wready,
    input logic [3:0] s_axi_arready,
    input logic [3:0] s_axi_bvalid,
    input logic [3:0] s_axi_rvalid,
    input logic [1:0] m_axi_awvalid,
    input logic [2*`CPO_FID_W-1:0] m_axi_awid,
    input logic [2*`CPO_LEN_W-1:0] m_axi_awlen,
    input logic [2*`CPO_SIZE_W-1:0] m_axi_awsize,
    input logic [2*`CPO_BURST_W-1:0] m_axi_awburst,
    input logic [1:0] m_axi_awlock,
    input logic [2*`CPO_CACHE_W-1:0] m_axi_awcache,
    input logic [1:0] m_axi_arvalid,
    input logic [2*`CPO_FID_W-1:0] m_axi_arid,
    input logic [1:0] fault_o
);

    default clocking cb @(posedge clk);
    endclocking

    // Hold look-back checks off just after reset
    logic reset_recent;

    cpo_sva_reset_guard #(
        .LOOK_BACK(2)
    ) u_reset_guard (
        .clk(clk),
        .rst_n(rst_n),
        .reset_recent(reset_recent)
    );

    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    logic was_reset_reg;

    // Handshake state of each core, rebuilt from the ports
    logic [3:0] seen;
    logic [3:0] seen_reg;
    logic [3:0] window_reg;
    logic [3:0] release_reg;
    logic [3:0] release_done_reg;
    logic [3:0] timeout_reg;
    logic [3:0] in_window;
    logic [3:0] waiting;
    logic [3:0] isolated;

    // A request is seen when the handshake is idle. The window opens in the cycle after an
    // accepted request and closes with a timeout deny or two cycles after the release.
    assign in_window = window_reg | (seen_reg & ~offline_deny);
    assign seen = offline_req & ~offline_ack & ~offline_deny & ~window_reg & ~seen_reg;
    assign waiting = in_window & ~offline_ack;
    assign isolated = offline_ack & ~release_reg;

    always @(posedge clk) begin
        was_reset_reg <= !rst_n;
        if (!rst_n) begin
            seen_reg <= 4'd0;
            window_reg <= 4'd0;
            release_reg <= 4'd0;
            release_done_reg <= 4'd0;
            timeout_reg <= 4'd0;
        end else begin
            seen_reg <= seen;
            window_reg <= (in_window & ~(waiting & offline_deny)) & ~release_reg;
            release_reg <= offline_ack & ~offline_req & ~release_reg;
            release_done_reg <= release_reg;
            timeout_reg <= waiting & offline_deny;
        end
    end

    // Check the outputs in reset
    a_reset_quiet :
    assert property (disable iff (1'b0) was_reset_reg && !rst_n |-> !(|offline_ack) && !(|offline_deny));

    for (genvar core = 0; core < 4; core++) begin : g_core
        localparam int PAIR = core / 2;
        localparam logic ROLE = core % 2;
        localparam int PARTNER = core ^ 1;

        logic fabric_ar_of_core;
        logic fabric_aw_of_core;
        logic drained_line_shape;

        assign fabric_ar_of_core = m_axi_arvalid[PAIR] &&
            (m_axi_arid[PAIR*`CPO_FID_W+`CPO_FID_W-1] == ROLE);
        assign fabric_aw_of_core = m_axi_awvalid[PAIR] &&
            (m_axi_awid[PAIR*`CPO_FID_W+`CPO_FID_W-1] == ROLE);

        // A line drained from the gate carries ID 0, and a device line its own ID with bit 6
        // clear, so the fabric port can't tell them from the primary's own writes. For the even
        // core only writes that no drained line could be are checked.
        assign drained_line_shape =
            ((m_axi_awid[PAIR*`CPO_FID_W+:`CPO_FID_W] == `CPO_NORMAL_FID) &&
             (m_axi_awsize[PAIR*`CPO_SIZE_W+:`CPO_SIZE_W] == `CPO_SIZE_16B) &&
             (m_axi_awburst[PAIR*`CPO_BURST_W+:`CPO_BURST_W] == `CPO_BURST_INCR) &&
             !m_axi_awlock[PAIR]) ||
            (!m_axi_awcache[PAIR*`CPO_CACHE_W+`CPO_CACHE_MODIFIABLE] &&
             (m_axi_awlen[PAIR*`CPO_LEN_W+:`CPO_LEN_W] == 8'd0));

        // Check the requester's side of the four phases
        a_req_falls_after_answer :
        assert property (disable iff ($sampled(reset_recent)) 
            $fell(offline_req[core]) |->
                $past(offline_ack[core] || offline_deny[core]));

        a_req_rises_when_idle :
        assert property (disable iff ($sampled(reset_recent)) 
            $rose(offline_req[core]) |->
                $past(!offline_ack[core] && !offline_deny[core]));

        // Check the answers
        a_ack_deny_exclusive :
        assert property (!(offline_ack[core] && offline_deny[core]));

        a_answer_next_cycle :
        assert property (seen_reg[core] |-> !offline_ack[core] &&
            (offline_deny[core] || (core_drain_req[core] && !core_flush_req[core])));

        a_deny_rise_on_request :
        assert property (disable iff ($sampled(reset_recent)) $rose(offline_deny[core]) |-> $past(offline_req[core]) &&
            ($past(seen_reg[core] || seen[core]) || $past(waiting[core])));

        a_deny_holds :
        assert property (offline_deny[core] && offline_req[core] |=> offline_deny[core]);

        a_deny_falls :
        assert property (offline_deny[core] && !offline_req[core] |=> !offline_deny[core]);

        a_ack_rises_after_flush :
        assert property (disable iff ($sampled(reset_recent)) $rose(offline_ack[core]) |->
            $past(waiting[core] && core_flush_req[core] && core_flush_ack[core]));

        a_ack_follows_flush_ack :
        assert property (
            waiting[core] && !offline_deny[core] && core_flush_req[core] && core_flush_ack[core]
                |=> offline_ack[core]);

        a_flush_follows_drain_ack :
        assert property (
            waiting[core] && !offline_deny[core] && !core_flush_req[core] && core_drain_ack[core]
                |=> core_flush_req[core]);

        a_no_flush_before_drain_ack :
        assert property (
            waiting[core] && !core_flush_req[core] && !core_drain_ack[core] |=>
                !core_flush_req[core] || !in_window[core]);

        // Check that drain_req holds from acceptance while the core is offline
        a_drain_held :
        assert property (waiting[core] && !offline_deny[core] |-> core_drain_req[core]);

        a_drain_held_offline :
        assert property (offline_ack[core] && offline_req[core] |->
            core_drain_req[core] && core_flush_req[core]);

        a_ack_holds :
        assert property (offline_ack[core] && offline_req[core] |=> offline_ack[core]);

        // Check the release: flush_req falls at once, drain_req too unless the pair is in fault
        // mode, and the ack falls a cycle later. With fault_o at 01 two cycles after the
        // release no pair held a fault record, so the pair was not in fault mode.
        a_release_flush :
        assert property (release_reg[core] |-> offline_ack[core] && !core_flush_req[core]);

        a_release_ack_falls :
        assert property (release_done_reg[core] |-> !offline_ack[core]);

        a_release_drain :
        assert property (disable iff ($sampled(reset_recent)) release_done_reg[core] && (fault_o == `CPO_FAULT_OK) |->
            !$past(core_drain_req[core]));

        a_timeout_flush :
        assert property (disable iff ($sampled(reset_recent)) timeout_reg[core] |-> !$past(core_flush_req[core]));

        a_timeout_drain :
        assert property (disable iff ($sampled(reset_recent)) timeout_reg[core] && (fault_o == `CPO_FAULT_OK) |->
            !$past(core_drain_req[core]));

        // Check the isolation at the core port and toward the fabric
        a_isolated_port :
        assert property (isolated[core] |-> !s_axi_awready[core] && !s_axi_wready[core] &&
            !s_axi_arready[core] && !s_axi_bvalid[core] && !s_axi_rvalid[core]);

        a_isolated_fabric_read :
        assert property (isolated[core] |-> !fabric_ar_of_core);

        if (ROLE) begin : g_odd
            a_isolated_fabric_write :
            assert property (isolated[core] |-> !fabric_aw_of_core);
        end else begin : g_even
            a_isolated_fabric_write :
            assert property (isolated[core] |-> !fabric_aw_of_core || drained_line_shape);
        end

        a_no_state_access :
        assert property (in_window[core] |-> !core_st_valid[core]);

        // Cover acceptance, each denial seen at the ports, and both kinds of release
        c_accept :
        cover property (seen_reg[core] && !offline_deny[core]);
        c_deny_at_once :
        cover property (seen_reg[core] && offline_deny[core]);
        c_deny_partner_offline :
        cover property (seen_reg[core] && offline_deny[core] && in_window[PARTNER]);
        c_deny_drain_timeout :
        cover property (disable iff ($sampled(reset_recent)) timeout_reg[core] && !$past(core_flush_req[core], 2));
        c_deny_flush_timeout :
        cover property (disable iff ($sampled(reset_recent)) timeout_reg[core] && $past(core_flush_req[core], 2));
        c_release :
        cover property (release_reg[core] && !core_drain_req[core]);
        c_release_in_fault :
        cover property (release_reg[core] && core_drain_req[core]);
        c_request_in_cycle_zero :
        cover property (seen[core] && was_reset_reg);

        if (ROLE) begin : g_pair_tie
            c_deny_same_cycle :
            cover property (seen_reg[core] && seen_reg[PARTNER] && offline_deny[core] &&
                            !offline_deny[PARTNER]);
        end
    end

endmodule

bind cpo_top cpo_offline_sva u_offline_sva (
    .clk(clk),
    .rst_n(rst_n),
    .offline_req(offline_req),
    .offline_ack(offline_ack),
    .offline_deny(offline_deny),
    .core_drain_req(core_drain_req),
    .core_drain_ack(core_drain_ack),
    .core_flush_req(core_flush_req),
    .core_flush_ack(core_flush_ack),
    .core_st_valid(core_st_valid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready(s_axi_wready),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_rvalid(s_axi_rvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awid(m_axi_awid),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arid(m_axi_arid),
    .fault_o(fault_o)
);
