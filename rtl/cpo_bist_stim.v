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

    localparam STATE_W = `CPO_BIST_STATE_W;
    localparam CHAINS = `CPO_BIST_CHAINS;
    localparam CHANNELS = `CPO_BIST_CHANNELS;
    localparam CHANNEL_STRIDE = STATE_W / CHANNELS;

    // Feedback taps of x^64 + x^63 + x^61 + x^60 + 1
    localparam [STATE_W-1:0] FEEDBACK_TAPS = 64'hD800_0000_0000_0000;

    // Stimulus sources
    localparam [1:0] SRC_GEN = 2'd0;
    localparam [1:0] SRC_CHAIN = 2'd1;
    localparam [1:0] SRC_IDLE = 2'd2;

    // Chain-test sequence phase, counted mod 4
    localparam PHASE_W = 2;

    reg [STATE_W-1:0] gen_reg;
    reg [STATE_W-1:0] gen_next;
    reg [CHAINS-1:0] stim_reg;
    reg [CHAINS-1:0] stim_next;
    reg [PHASE_W-1:0] phase_reg;
    reg [PHASE_W-1:0] phase_next;

    // The phase shifter's taps leave one generator bit unread
    /* verilator lint_off UNUSEDSIGNAL */
    wire [STATE_W-1:0] state;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [CHAINS-1:0] phase_out;
    wire feedback;
    reg [STATE_W-1:0] gen_step;
    wire gen_move;
    wire chain_ones;
    integer channel;

    assign state = gen_reg;

    // Phase shifter
    `include "cpo_bist_phase_taps.vh"

    // Step the ring generator
    assign feedback = ^(gen_reg & FEEDBACK_TAPS);

    always @(*) begin
        gen_step = {gen_reg[STATE_W-2:0], feedback};
        if (inject_en) begin
            for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
                gen_step[channel*CHANNEL_STRIDE] = gen_step[channel*CHANNEL_STRIDE] ^ slice[channel];
            end
        end
    end

    assign gen_move = init_step || (strobe && (src_sel == SRC_GEN));

    always @(*) begin
        gen_next = gen_reg;
        if (gen_seed) begin
            gen_next = act_seed;
        end else if (gen_clear) begin
            gen_next = {STATE_W{1'b0}};
        end else if (gen_move) begin
            gen_next = gen_step;
        end
    end

    // Select the next stimulus
    assign chain_ones = !phase_reg[1];

    always @(*) begin
        stim_next  = stim_reg;
        phase_next = phase_reg;
        if (test_start) begin
            stim_next  = {CHAINS{1'b0}};
            phase_next = {PHASE_W{1'b0}};
        end else if (strobe) begin
            case (src_sel)
                SRC_GEN:  stim_next = phase_out;
                SRC_CHAIN: begin
                    stim_next  = {CHAINS{chain_ones}};
                    phase_next = phase_reg + 1'b1;
                end
                SRC_IDLE: stim_next = {CHAINS{1'b0}};
                default:  stim_next = {CHAINS{1'b0}};
            endcase
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            gen_reg   <= {STATE_W{1'b0}};
            stim_reg  <= {CHAINS{1'b0}};
            phase_reg <= {PHASE_W{1'b0}};
        end else begin
            gen_reg   <= gen_next;
            stim_reg  <= stim_next;
            phase_reg <= phase_next;
        end
    end

    assign stim = stim_reg;

endmodule
