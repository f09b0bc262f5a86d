// BIST response checks

`include "cpo_bist_defs.vh"

module cpo_bist_resp_sva (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_BIST_CHAINS-1:0] act_mask,
    input logic test_start,
    input logic misr_clear,
    input logic strobe,
    input logic misr_en,
    input logic [`CPO_BIST_CHAINS-1:0] scan_out,
    input logic [`CPO_BIST_STATE_W-1:0] signature,
    input logic chain_fail,
    input logic [`CPO_BIST_CHAIN_IDX_W-1:0] fail_first,
    input logic [`CPO_BIST_CHAIN_CNT_W-1:0] fail_count,
    input logic [`CPO_BIST_CHAINS-1:0] history_reg,
    input logic [`CPO_BIST_CHAINS-1:0] history_old_reg,
    input logic [`CPO_BIST_CHAINS-1:0] fail_reg
);

    localparam int STATE_W = `CPO_BIST_STATE_W;
    localparam int CHAINS = `CPO_BIST_CHAINS;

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

    // Find the lowest failing chain
    function automatic int lowest(input logic [CHAINS-1:0] chains);
        for (int chain = 0; chain < CHAINS; chain++) begin
            if (chains[chain]) return chain;
        end
        return 0;
    endfunction

    logic [STATE_W-1:0] misr_step;

    assign misr_step = {signature[STATE_W-2:0],
                        signature[63] ^ signature[62] ^ signature[60] ^ signature[59]} ^
        (scan_out & ~act_mask);

    // Check the controls meet as agreed
    a_clear_apart_from_strobe :
    assert property (misr_clear |-> !strobe);

    // Check the MISR moves only at an enabled strobe or a clear
    a_misr_holds :
    assert property (disable iff ($sampled(reset_recent)) !(strobe && misr_en) && !misr_clear && !test_start |=> $stable(signature));

    a_misr_clear :
    assert property (misr_clear || test_start |=> signature == '0);

    // verilog_format: off
    a_misr_step :
    assert property (disable iff ($sampled(reset_recent)) strobe && misr_en && !misr_clear && !test_start |=>
        signature == $past(misr_step));
    // verilog_format: on

    // Check the history moves only at a strobe or a start
    a_history_holds :
    assert property (disable iff ($sampled(reset_recent)) !strobe && !test_start |=> $stable(history_reg) && $stable(history_old_reg));

    // Compare with === because the first load shifts out the core's unknown state
    // verilog_format: off
    a_history_shifts :
    assert property (disable iff ($sampled(reset_recent)) strobe && !test_start |=>
        (history_reg === $past(scan_out)) && (history_old_reg === $past(history_reg)));
    // verilog_format: on

    // Check the failing-chain record
    a_fail_start_clear :
    assert property (test_start |=> fail_reg == '0 && !chain_fail && fail_count == '0);

    a_fail_grows :
    assert property (disable iff ($sampled(reset_recent)) !test_start |=> (fail_reg & $past(fail_reg)) == $past(fail_reg));

    a_count_range :
    assert property (int'(fail_count) <= CHAINS);

    a_count_needs_fail :
    assert property (fail_count != '0 |-> chain_fail);

    a_fail_flag :
    assert property (!test_start |=> chain_fail == (fail_reg != '0));

    // verilog_format: off
    a_results_settle :
    assert property (disable iff ($sampled(reset_recent)) !test_start ##1 (!test_start && $stable(fail_reg)) |=>
        int'(fail_count) == $countones($past(fail_reg)) &&
        int'(fail_first) == lowest($past(fail_reg)));
    // verilog_format: on

endmodule

bind cpo_bist_resp cpo_bist_resp_sva u_resp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .act_mask(act_mask),
    .test_start(test_start),
    .misr_clear(misr_clear),
    .strobe(strobe),
    .misr_en(misr_en),
    .scan_out(scan_out),
    .signature(signature),
    .chain_fail(chain_fail),
    .fail_first(fail_first),
    .fail_count(fail_count),
    .history_reg(history_reg),
    .history_old_reg(history_old_reg),
    .fail_reg(fail_reg)
);
