// BIST stimulus checks

`include "cpo_bist_defs.vh"

module cpo_bist_stim_sva (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_BIST_STATE_W-1:0] act_seed,
    input logic test_start,
    input logic [1:0] src_sel,
    input logic gen_seed,
    input logic gen_clear,
    input logic inject_en,
    input logic strobe,
    input logic init_step,
    input logic [`CPO_BIST_CHANNELS-1:0] slice,
    input logic [`CPO_BIST_CHAINS-1:0] stim,
    input logic [`CPO_BIST_STATE_W-1:0] gen_reg,
    input logic [`CPO_BIST_CHAINS-1:0] phase_out
);

    localparam int STATE_W = `CPO_BIST_STATE_W;
    localparam int CHAINS = `CPO_BIST_CHAINS;
    localparam int CHANNELS = `CPO_BIST_CHANNELS;
    localparam logic [1:0] SRC_GEN = 2'd0;
    localparam logic [1:0] SRC_CHAIN = 2'd1;
    localparam logic [1:0] SRC_IDLE = 2'd2;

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

    // Step the generator as the polynomial gives it
    function automatic logic [STATE_W-1:0] step(input logic [STATE_W-1:0] state, input logic inject,
                                                input logic [CHANNELS-1:0] bits);
        logic [STATE_W-1:0] next;
        next = {state[STATE_W-2:0], state[63] ^ state[62] ^ state[60] ^ state[59]};
        if (inject) begin
            for (int channel = 0; channel < CHANNELS; channel++) begin
                next[8*channel] ^= bits[channel];
            end
        end
        return next;
    endfunction

    logic gen_move;

    assign gen_move = init_step || (strobe && (src_sel == SRC_GEN));

    // Check the controls meet as agreed
    a_source_known :
    assert property (strobe |-> src_sel inside {SRC_GEN, SRC_CHAIN, SRC_IDLE});

    a_load_apart_from_step :
    assert property ((gen_seed || gen_clear) |-> !strobe && !init_step);

    a_init_not_strobe :
    assert property (init_step |-> !strobe);

    // Check ST moves only at a strobe or a start
    a_stim_moves_at_strobe :
    assert property (disable iff ($sampled(reset_recent)) !strobe && !test_start |=> $stable(stim));

    a_stim_start_clear :
    assert property (test_start |=> stim == '0);

    a_stim_takes_phase :
    assert property (disable iff ($sampled(reset_recent)) strobe && !test_start && (src_sel == SRC_GEN) |=> stim == $past(phase_out));

    a_stim_chain_sequence :
    assert property (strobe && !test_start && (src_sel == SRC_CHAIN) |=>
        (stim == '0) || (stim == {CHAINS{1'b1}}));

    a_stim_idle_zero :
    assert property (strobe && !test_start && (src_sel == SRC_IDLE) |=> stim == '0);

    // Check the generator moves only at its steps and loads
    a_gen_holds :
    assert property (disable iff ($sampled(reset_recent)) !gen_move && !gen_seed && !gen_clear |=> $stable(gen_reg));

    a_gen_seed :
    assert property (disable iff ($sampled(reset_recent)) gen_seed |=> gen_reg == $past(act_seed));

    a_gen_clear :
    assert property (gen_clear && !gen_seed |=> gen_reg == '0);

    // verilog_format: off
    a_gen_step :
    assert property (disable iff ($sampled(reset_recent)) gen_move && !gen_seed && !gen_clear |=>
        gen_reg == step($past(gen_reg), $past(inject_en), $past(slice)));
    // verilog_format: on

endmodule

bind cpo_bist_stim cpo_bist_stim_sva u_stim_sva (
    .clk(clk),
    .rst_n(rst_n),
    .act_seed(act_seed),
    .test_start(test_start),
    .src_sel(src_sel),
    .gen_seed(gen_seed),
    .gen_clear(gen_clear),
    .inject_en(inject_en),
    .strobe(strobe),
    .init_step(init_step),
    .slice(slice),
    .stim(stim),
    .gen_reg(gen_reg),
    .phase_out(phase_out)
);
