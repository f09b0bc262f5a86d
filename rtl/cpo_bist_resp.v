// BIST response

`include "cpo_bist_defs.vh"

module cpo_bist_resp (
    input wire clk,
    input wire rst_n,

    // Active settings
    input wire [`CPO_BIST_CHAINS-1:0] act_mask,

    // Control
    input wire test_start,
    input wire misr_clear,
    input wire strobe,
    input wire misr_en,
    input wire chain_check,

    // Entry register of the core under test
    input wire [`CPO_BIST_CHAINS-1:0] scan_out,

    // Results
    output wire [`CPO_BIST_STATE_W-1:0] signature,
    output wire chain_fail,
    output wire [`CPO_BIST_CHAIN_IDX_W-1:0] fail_first,
    output wire [`CPO_BIST_CHAIN_CNT_W-1:0] fail_count
);

    assign signature  = {`CPO_BIST_STATE_W{1'b0}};
    assign chain_fail = 1'b0;
    assign fail_first = {`CPO_BIST_CHAIN_IDX_W{1'b0}};
    assign fail_count = {`CPO_BIST_CHAIN_CNT_W{1'b0}};

endmodule
