// BIST register file

`include "cpo_bist_defs.vh"

module cpo_bist_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`CPO_BIST_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pslverr,

    // Commands
    output wire cmd_start,
    output wire cmd_abort,

    // Sequencer status
    input wire seq_idle,
    input wire seq_pending,
    input wire [`CPO_BIST_STEP_ID_W-1:0] seq_step,
    input wire test_done,
    input wire [`CPO_BIST_RES_W-1:0] test_result,
    input wire [`CPO_BIST_PATTERNS_W-1:0] patterns_done,
    input wire [`CPO_BIST_CHAIN_IDX_W-1:0] fail_first,
    input wire [`CPO_BIST_CHAIN_CNT_W-1:0] fail_count,
    input wire [`CPO_BIST_STATE_W-1:0] signature,

    // Active settings
    output wire [`CPO_BIST_CORE_W-1:0] act_core,
    output wire [`CPO_BIST_MODE_W-1:0] act_mode,
    output wire act_chain_first,
    output wire [`CPO_BIST_PULSES_W-1:0] act_pulses,
    output wire [`CPO_BIST_SETTLE_W-1:0] act_settle,
    output wire [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    output wire [`CPO_BIST_INIT_W-1:0] act_init,
    output wire [`CPO_BIST_LENGTH_W-1:0] act_length,
    output wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    output wire [`CPO_BIST_STATE_W-1:0] act_seed,
    output wire [`CPO_BIST_CHAINS-1:0] act_mask,
    output wire [`CPO_BIST_ADDR_W-5:0] act_base,
    output wire [`CPO_BIST_STATE_W-1:0] act_expect,
    output wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_offline,
    output wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch,

    // Interrupt and dual-rail fault
    output wire irq_o,
    output wire [1:0] fault_o
);
    assign s_apb_pready = 1'b0;
    assign s_apb_prdata = {`CPO_BIST_APB_DATA_W{1'b0}};
    assign s_apb_pslverr = 1'b0;
    assign cmd_start = 1'b0;
    assign cmd_abort = 1'b0;
    assign act_core = {`CPO_BIST_CORE_W{1'b0}};
    assign act_mode = `CPO_BIST_MODE_PRPG;
    assign act_chain_first = 1'b0;
    assign act_pulses = {`CPO_BIST_PULSES_W{1'b0}};
    assign act_settle = {`CPO_BIST_SETTLE_W{1'b0}};
    assign act_divider = {`CPO_BIST_DIVIDER_W{1'b0}};
    assign act_init = {`CPO_BIST_INIT_W{1'b0}};
    assign act_length = {`CPO_BIST_LENGTH_W{1'b0}};
    assign act_patterns = {`CPO_BIST_PATTERNS_W{1'b0}};
    assign act_seed = {`CPO_BIST_STATE_W{1'b0}};
    assign act_mask = {`CPO_BIST_CHAINS{1'b0}};
    assign act_base = {(`CPO_BIST_ADDR_W - 4) {1'b0}};
    assign act_expect = {`CPO_BIST_STATE_W{1'b0}};
    assign act_tmo_offline = {`CPO_BIST_TMO_LOG_W{1'b0}};
    assign act_tmo_fetch = {`CPO_BIST_TMO_LOG_W{1'b0}};
    assign irq_o = 1'b0;
    assign fault_o = `CPO_BIST_FAULT_OK;

endmodule
