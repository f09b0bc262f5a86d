// Replication unit assertions

`include "cpo_defs.vh"

module cpo_rep_sva #(
    parameter MAX_SKEW = `CPO_SKEW_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_SKEW_W-1:0] cfg_skew,
    input logic lock_active,
    input logic rep_record,
    input logic chk_direct,
    input logic chk_cut,
    input logic irq_freeze,
    input logic chk_outstanding,
    input logic line_b_filled,
    input logic checker_slices_busy,
    input logic [2*`CPO_IRQ_W-1:0] irq_sync,
    input logic [2*`CPO_IRQ_W-1:0] core_irq,
    input logic [1:0] core_drain_req,
    input logic [1:0] core_flush_req,
    input logic drain_req_p,
    input logic flush_req_p,
    input logic [2*`CPO_AXI_A_W-1:0] mux_aw,
    input logic [1:0] m_axi_awvalid,
    input logic [1:0] m_axi_awready,
    input logic [2*`CPO_AXI_WD_W-1:0] mux_w,
    input logic [1:0] m_axi_wvalid,
    input logic [1:0] m_axi_wready,
    input logic [2*`CPO_AXI_A_W-1:0] mux_ar,
    input logic [1:0] m_axi_arvalid,
    input logic [1:0] m_axi_arready,
    input logic [1:0] m_axi_bvalid,
    input logic [1:0] m_axi_rvalid,
    input logic [1:0] offline_isolate,
    input logic [1:0] s_axi_awready,
    input logic [1:0] s_axi_wready,
    input logic [1:0] s_axi_arready,
    input logic [1:0] s_axi_bvalid,
    input logic [1:0] s_axi_bready,
    input logic [1:0] s_axi_rvalid,
    input logic [1:0] s_axi_rready,
    input logic [2*(`CPO_ID_W+`CPO_RESP_W)-1:0] core_b,
    input logic [2*(`CPO_ID_W+`CPO_DATA_W+`CPO_RESP_W+1)-1:0] core_r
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

    localparam int A_W = `CPO_AXI_A_W;
    localparam int WD_W = `CPO_AXI_WD_W;
    localparam int B_W = `CPO_ID_W + `CPO_RESP_W;
    localparam int R_W = `CPO_ID_W + `CPO_DATA_W + `CPO_RESP_W + 1;
    localparam int IRQ_W = `CPO_IRQ_W;

    logic checker_sunk;

    assign checker_sunk = lock_active || chk_cut;

    // Hold mux-side requests until taken
    for (genvar core = 0; core < 2; core++) begin : g_core
        a_aw_stable :
        assert property (@(posedge clk) disable iff ($sampled(reset_recent))
            m_axi_awvalid[core] && !m_axi_awready[core]
            |=> m_axi_awvalid[core] && $stable(
            mux_aw[core*A_W+:A_W]
        ));

        a_w_stable :
        assert property (@(posedge clk) disable iff ($sampled(reset_recent))
            m_axi_wvalid[core] && !m_axi_wready[core]
            |=> m_axi_wvalid[core] && $stable(
            mux_w[core*WD_W+:WD_W]
        ));

        a_ar_stable :
        assert property (@(posedge clk) disable iff ($sampled(reset_recent))
            m_axi_arvalid[core] && !m_axi_arready[core]
            |=> m_axi_arvalid[core] && $stable(
            mux_ar[core*A_W+:A_W]
        ));
    end

    // Hold the primary's responses until taken
    a_primary_b_stable :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        s_axi_bvalid[0] && !s_axi_bready[0] |=> s_axi_bvalid[0] && $stable(
        core_b[0+:B_W]
    ));

    a_primary_r_stable :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        s_axi_rvalid[0] && !s_axi_rready[0] |=> s_axi_rvalid[0] && $stable(
        core_r[0+:R_W]
    ));

    // Keep a sunk checker off the fabric
    a_checker_off_mux :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        checker_sunk |-> !m_axi_awvalid[1] && !m_axi_wvalid[1] && !m_axi_arvalid[1]);

    a_checker_slices_empty :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        checker_sunk |-> !checker_slices_busy);

    a_no_fabric_response_to_checker :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        checker_sunk |-> !m_axi_bvalid[1] && !m_axi_rvalid[1]);

    // Use line B only once it holds skew cycles
    a_line_b_filled :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        lock_active && !chk_direct |-> line_b_filled);

    a_skew_range :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        rep_record |-> cfg_skew >= 1 && cfg_skew <= MAX_SKEW);

    // Pass the primary's requests straight through
    a_primary_requests :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        core_drain_req[0] == drain_req_p && core_flush_req[0] == flush_req_p);

    // Freeze and release interrupt levels
    a_primary_frozen :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        irq_freeze && $past(irq_freeze) && !offline_isolate[0] && !$past(offline_isolate[0])
        |-> $stable(core_irq[0+:IRQ_W]));

    a_primary_live :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !irq_freeze |-> core_irq[0+:IRQ_W] == irq_sync[0+:IRQ_W]);

    a_checker_follows_frozen_primary :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        irq_freeze && (!lock_active || chk_direct) && (offline_isolate == 2'b00)
        |-> core_irq[IRQ_W+:IRQ_W] == core_irq[0+:IRQ_W]);

    // Cut an isolated core off the arbiter and present nothing to it
    for (genvar core = 0; core < 2; core++) begin : g_isolated
        a_isolated_off_mux :
        assert property (@(posedge clk) disable iff (!$sampled(rst_n))
            offline_isolate[core] |-> !m_axi_awvalid[core] && !m_axi_wvalid[core] &&
            !m_axi_arvalid[core]);

        a_isolated_quiet :
        assert property (@(posedge clk) disable iff (!$sampled(rst_n))
            offline_isolate[core] |-> !s_axi_awready[core] && !s_axi_wready[core] &&
            !s_axi_arready[core] && !s_axi_bvalid[core] && !s_axi_rvalid[core]);

        a_isolated_own_irq :
        assert property (@(posedge clk) disable iff (!$sampled(rst_n))
            offline_isolate[core] |-> core_irq[core*IRQ_W+:IRQ_W] == irq_sync[core*IRQ_W+:IRQ_W]);

        c_isolated :
        cover property (@(posedge clk) disable iff (!$sampled(rst_n)) offline_isolate[core]);
    end

    a_isolated_split_only :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        offline_isolate != 2'b00 |-> !lock_active && !chk_cut && (offline_isolate != 2'b11));

    a_split_checker_live :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !lock_active && !irq_freeze |-> core_irq[IRQ_W+:IRQ_W] == irq_sync[IRQ_W+:IRQ_W]);

    // Leave rollback with every checker request answered
    a_cut_ends_idle :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent)) $fell(
        chk_cut
    ) |-> !$past(
        chk_outstanding
    ));

endmodule

bind cpo_rep cpo_rep_sva #(
    .MAX_SKEW(MAX_SKEW)
) u_cpo_rep_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_skew(cfg_skew),
    .lock_active(lock_active),
    .rep_record(rep_record),
    .chk_direct(chk_direct),
    .chk_cut(chk_cut),
    .irq_freeze(irq_freeze),
    .chk_outstanding(chk_outstanding),
    .line_b_filled(u_line_b.fill_reg >= cfg_skew),
    .checker_slices_busy(g_core[1].aw_m_valid | g_core[1].w_m_valid | g_core[1].ar_m_valid
        | slice_bvalid[1] | slice_rvalid[1]),
    .irq_sync(irq_sync),
    .core_irq(core_irq),
    .core_drain_req(core_drain_req),
    .core_flush_req(core_flush_req),
    .drain_req_p(drain_req_p),
    .flush_req_p(flush_req_p),
    .mux_aw({g_core[1].aw_m_data, g_core[0].aw_m_data}),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .mux_w({g_core[1].w_m_data, g_core[0].w_m_data}),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .mux_ar({g_core[1].ar_m_data, g_core[0].ar_m_data}),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_rvalid(m_axi_rvalid),
    .offline_isolate(offline_isolate),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready(s_axi_wready),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .core_b(slice_b),
    .core_r(slice_r)
);
