// Gate device-read side slot

`include "cpo_defs.vh"

module cpo_gate_dev (
    input wire clk,
    input wire rst_n,

    // Slot fill from the read pipeline
    input wire load,
    input wire [`CPO_AXI_A_W+`CPO_FID_W-`CPO_ID_W-1:0] load_data,
    input wire load_discarding,
    input wire load_parity,
    output wire slot_free,

    // Release conditions
    input wire lock_active,
    input wire [`CPO_SKEW_W-1:0] cfg_skew,
    input wire gate_discard,
    input wire discard_parity,
    input wire log_room,
    input wire writes_clear,

    // Fabric read issue
    output wire ar_valid,
    output wire [`CPO_AXI_A_W+`CPO_FID_W-`CPO_ID_W-1:0] ar_data,
    input wire ar_ready,
    input wire issue_locked,

    // Zero-data answer under discard
    input wire answer_busy,
    output wire answer,
    output wire [`CPO_FID_W-1:0] answer_id,
    output wire [`CPO_LEN_W-1:0] answer_len
);

    localparam A_W = `CPO_AXI_A_W + `CPO_FID_W - `CPO_ID_W;
    localparam A_ID_LSB = A_W - `CPO_FID_W;
    localparam A_LEN_LSB = A_ID_LSB - `CPO_ADDR_W - `CPO_LEN_W;
    localparam HOLD_W = `CPO_SKEW_W + 1;
    // The comparator flags within skew + 3 cycles and gate_discard follows a cycle later.
    localparam [HOLD_W-1:0] FLAG_LATENCY = 4;

    reg valid_reg;
    reg [HOLD_W-1:0] hold_reg;
    reg [A_W-1:0] data_reg;
    reg discarding_reg;
    reg parity_reg;
    reg presented_reg;
    wire discarded;
    wire overtaken;
    wire release_ok;

    // Find a read that was taken before or during a discard
    assign discarded = discarding_reg || (parity_reg != discard_parity);
    assign overtaken = discarded || gate_discard;

    // Hold until the comparator could have flagged the request
    assign release_ok = valid_reg && (hold_reg == {HOLD_W{1'b0}}) && log_room && writes_clear &&
        !overtaken;
    // Keep a presented read up until it is taken, even when a new write ends writes_clear,
    // because the arbiter may be held on another source meanwhile.
    assign ar_valid = valid_reg && (release_ok || issue_locked || presented_reg);
    assign ar_data = data_reg;

    // Answer a held read that a rollback overtook
    // The answer waits for the discard's second cycle, when the parity has turned, so that it does
    // not follow gate_discard of its own cycle into the forwarding unit's ID lookup. The read is
    // kept from the fabric in the first cycle all the same.
    assign answer = valid_reg && discarded && !issue_locked && !presented_reg && !answer_busy;
    assign answer_id = data_reg[A_ID_LSB+:`CPO_FID_W];
    assign answer_len = data_reg[A_LEN_LSB+:`CPO_LEN_W];

    assign slot_free = !valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 1'b0;
            hold_reg <= {HOLD_W{1'b0}};
            presented_reg <= 1'b0;
        end else if (load) begin
            valid_reg <= 1'b1;
            hold_reg <= lock_active ? {1'b0, cfg_skew} + FLAG_LATENCY : {HOLD_W{1'b0}};
            presented_reg <= 1'b0;
        end else begin
            presented_reg <= ar_valid && !ar_ready;
            if (hold_reg != {HOLD_W{1'b0}}) begin
                hold_reg <= hold_reg - 1'b1;
            end
            if ((ar_valid && ar_ready) || answer) begin
                valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (load) begin
            data_reg <= load_data;
            discarding_reg <= load_discarding;
            parity_reg <= load_parity;
        end
    end

endmodule
