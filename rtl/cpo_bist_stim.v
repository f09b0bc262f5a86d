// BIST stimulus

`include "cpo_bist_defs.vh"

module cpo_bist_stim (
    input wire clk,
    input wire rst_n,

    // Active settings
    input wire [`CPO_BIST_STATE_W-1:0] act_seed,

    // Control
    input wire test_start,
    input wire [1:0] src_sel,
    input wire gen_seed,
    input wire gen_clear,
    input wire inject_en,
    input wire strobe,
    input wire init_step,
    input wire [`CPO_BIST_CHANNELS-1:0] slice,

    // Stimulus register
    output wire [`CPO_BIST_CHAINS-1:0] stim
);

    assign stim = {`CPO_BIST_CHAINS{1'b0}};

endmodule
