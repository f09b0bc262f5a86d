// Comparator checks

`include "cpo_defs.vh"

module cpo_cmp_sva (
    input logic clk,
    input logic rst_n,
    input logic cmp_enable,
    input logic pri_awvalid,
    input logic [`CPO_AXI_A_W-1:0] pri_aw,
    input logic pri_wvalid,
    input logic [`CPO_AXI_WD_W-1:0] pri_w,
    input logic pri_arvalid,
    input logic [`CPO_AXI_A_W-1:0] pri_ar,
    input logic pri_bready,
    input logic pri_rready,
    input logic pri_drain_ack,
    input logic pri_flush_ack,
    input logic pri_ret_valid,
    input logic [`CPO_SIG_W-1:0] pri_ret_sig,
    input logic chk_awvalid,
    input logic [`CPO_AXI_A_W-1:0] chk_aw,
    input logic chk_wvalid,
    input logic [`CPO_AXI_WD_W-1:0] chk_w,
    input logic chk_arvalid,
    input logic [`CPO_AXI_A_W-1:0] chk_ar,
    input logic chk_bready,
    input logic chk_rready,
    input logic chk_drain_ack,
    input logic chk_flush_ack,
    input logic chk_ret_valid,
    input logic [`CPO_SIG_W-1:0] chk_ret_sig,
    input logic cmp_mismatch,
    input logic [`CPO_LANES-1:0] cmp_lanes,
    input logic cmp_selftest_fail,
    input logic cmp_selftest_event,
    input logic [3:0] lane_idle,
    input logic [3:0] inject_onehot,
    input logic [3:0] inject_reg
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

    logic any_difference;
    logic flagged;

    // Find a real difference on any lane
    assign any_difference =
        (pri_awvalid != chk_awvalid) ||
        (pri_wvalid != chk_wvalid) ||
        (pri_arvalid != chk_arvalid) ||
        (pri_bready != chk_bready) ||
        (pri_rready != chk_rready) ||
        (pri_drain_ack != chk_drain_ack) ||
        (pri_flush_ack != chk_flush_ack) ||
        (pri_ret_valid != chk_ret_valid) ||
        ((pri_awvalid || chk_awvalid) && (pri_aw != chk_aw)) ||
        ((pri_wvalid || chk_wvalid) && (pri_w != chk_w)) ||
        ((pri_arvalid || chk_arvalid) && (pri_ar != chk_ar)) ||
        ((pri_ret_valid || chk_ret_valid) && (pri_ret_sig != chk_ret_sig));

    // Track the flag of the current enable period
    always @(posedge clk) begin
        if (!rst_n || !cmp_enable) begin
            flagged <= 1'b0;
        end else if (cmp_mismatch) begin
            flagged <= 1'b1;
        end
    end

    // Check the flag latency of two cycles after arrival
    a_flag_latency :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        (cmp_enable && any_difference && !flagged && !cmp_mismatch) ##1 cmp_enable
        |-> ##[0:1] cmp_mismatch);

    // Check one pulse per enable period
    a_single_flag :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !(flagged && cmp_mismatch));

    a_flag_enabled :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        cmp_mismatch |-> $past(cmp_enable));

    a_flag_has_lane :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        cmp_mismatch |-> (cmp_lanes[`CPO_LANE_SELFTEST-1:0] != '0));

    // Check injections use an idle lane, one at a time
    a_inject_idle :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        (inject_onehot & ~lane_idle) == '0);

    a_inject_onehot :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(inject_onehot));

    a_inject_enabled :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        inject_onehot != '0 |-> cmp_enable);

    a_inject_taken :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        cmp_enable && (lane_idle != '0) |-> inject_onehot != '0);

    a_event_follows :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        cmp_selftest_event == $past(inject_reg != '0));

    a_fail_lane :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        cmp_selftest_fail |-> cmp_lanes[`CPO_LANE_SELFTEST]);

    // Check outputs are known
    a_outputs_known :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(
        {cmp_mismatch, cmp_lanes, cmp_selftest_fail, cmp_selftest_event}
    ));

    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |=> !cmp_mismatch && !cmp_selftest_fail);

    c_mismatch :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmp_mismatch);

    c_selftest_fail :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n)) cmp_selftest_fail);

    c_ready_in_test_cycle :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n))
        (inject_onehot != '0) && (pri_bready != chk_bready));

endmodule

bind cpo_cmp cpo_cmp_sva u_cmp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_enable(cmp_enable),
    .pri_awvalid(pri_awvalid),
    .pri_aw(pri_aw),
    .pri_wvalid(pri_wvalid),
    .pri_w(pri_w),
    .pri_arvalid(pri_arvalid),
    .pri_ar(pri_ar),
    .pri_bready(pri_bready),
    .pri_rready(pri_rready),
    .pri_drain_ack(pri_drain_ack),
    .pri_flush_ack(pri_flush_ack),
    .pri_ret_valid(pri_ret_valid),
    .pri_ret_sig(pri_ret_sig),
    .chk_awvalid(chk_awvalid),
    .chk_aw(chk_aw),
    .chk_wvalid(chk_wvalid),
    .chk_w(chk_w),
    .chk_arvalid(chk_arvalid),
    .chk_ar(chk_ar),
    .chk_bready(chk_bready),
    .chk_rready(chk_rready),
    .chk_drain_ack(chk_drain_ack),
    .chk_flush_ack(chk_flush_ack),
    .chk_ret_valid(chk_ret_valid),
    .chk_ret_sig(chk_ret_sig),
    .cmp_mismatch(cmp_mismatch),
    .cmp_lanes(cmp_lanes),
    .cmp_selftest_fail(cmp_selftest_fail),
    .cmp_selftest_event(cmp_selftest_event),
    .lane_idle(lane_idle),
    .inject_onehot(inject_onehot),
    .inject_reg(inject_reg)
);
