// Logic BIST test sequencer

`include "cpo_bist_defs.vh"

module cpo_bist_seq (
    input wire clk,
    input wire rst_n,

    // Commands
    input wire cmd_start,
    input wire cmd_abort,

    // Active settings
    input wire [`CPO_BIST_CORE_W-1:0] act_core,
    input wire [`CPO_BIST_MODE_W-1:0] act_mode,
    input wire [`CPO_BIST_STATE_W-1:0] act_expect,
    input wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_offline,
    input wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch,

    // Offline handshake
    output wire [`CPO_BIST_CORES-1:0] offline_req,
    input  wire [`CPO_BIST_CORES-1:0] offline_ack,
    input  wire [`CPO_BIST_CORES-1:0] offline_deny,

    // Test waveform
    output wire run_start,
    output wire run_exit,
    input wire run_done,
    input wire exit_done,
    input wire step_wait,
    input wire [`CPO_BIST_STEP_ID_W-1:0] occ_step,

    // Pattern fetch
    output wire fetch_start,
    output wire fetch_stop,
    input  wire fetch_error,
    input  wire fetch_idle,

    // Response
    input wire [`CPO_BIST_STATE_W-1:0] signature,
    input wire chain_fail,

    // Status
    output wire seq_idle,
    output wire seq_pending,
    output wire [`CPO_BIST_STEP_ID_W-1:0] seq_step,
    output wire test_done,
    output wire [`CPO_BIST_RES_W-1:0] test_result
);

    assign offline_req = {`CPO_BIST_CORES{1'b0}};
    assign run_start = 1'b0;
    assign run_exit = 1'b0;
    assign fetch_start = 1'b0;
    assign fetch_stop = 1'b0;
    assign seq_idle = 1'b1;
    assign seq_pending = 1'b0;
    assign seq_step = `CPO_BIST_ST_IDLE;
    assign test_done = 1'b0;
    assign test_result = `CPO_BIST_RES_NONE;

endmodule
