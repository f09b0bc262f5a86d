// Logic BIST test waveform

`include "cpo_bist_defs.vh"

module cpo_bist_occ (
    input wire clk,
    input wire rst_n,

    // Sequencer
    input wire cmd_start,
    input wire run_start,
    input wire run_exit,
    output wire run_done,
    output wire exit_done,
    output wire step_wait,
    output wire [`CPO_BIST_STEP_ID_W-1:0] occ_step,

    // Active settings
    input wire [`CPO_BIST_MODE_W-1:0] act_mode,
    input wire act_chain_first,
    input wire [`CPO_BIST_PULSES_W-1:0] act_pulses,
    input wire [`CPO_BIST_SETTLE_W-1:0] act_settle,
    input wire [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    input wire [`CPO_BIST_INIT_W-1:0] act_init,
    input wire [`CPO_BIST_LENGTH_W-1:0] act_length,
    input wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns,

    // Stream and chain check
    input wire stream_ready,
    input wire chain_fail,

    // Test port values for the next cycle
    output wire test_mode_next,
    output wire scan_en_next,
    output wire clk_en_next,
    output wire core_reset_next,

    // Scan path controls
    output wire strobe,
    output wire init_step,
    output wire take,
    output wire [1:0] src_sel,
    output wire gen_seed,
    output wire gen_clear,
    output wire inject_en,
    output wire test_start,
    output wire misr_clear,
    output wire misr_en,
    output wire chain_check,
    output wire [`CPO_BIST_PATTERNS_W-1:0] patterns_done
);

    assign run_done = 1'b0;
    assign exit_done = 1'b0;
    assign step_wait = 1'b0;
    assign occ_step = `CPO_BIST_ST_IDLE;
    assign test_mode_next = 1'b0;
    assign scan_en_next = 1'b0;
    assign clk_en_next = 1'b1;
    assign core_reset_next = 1'b0;
    assign strobe = 1'b0;
    assign init_step = 1'b0;
    assign take = 1'b0;
    assign src_sel = 2'd0;
    assign gen_seed = 1'b0;
    assign gen_clear = 1'b0;
    assign inject_en = 1'b0;
    assign test_start = 1'b0;
    assign misr_clear = 1'b0;
    assign misr_en = 1'b0;
    assign chain_check = 1'b0;
    assign patterns_done = {`CPO_BIST_PATTERNS_W{1'b0}};

endmodule
