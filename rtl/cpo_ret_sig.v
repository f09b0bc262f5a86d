// Retire beat signature

`include "cpo_defs.vh"

module cpo_ret_sig (
    input wire [`CPO_RET_SLOTS-1:0] ret_valid,
    input wire [`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] ret_pc,
    input wire [`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] ret_insn,
    input wire [`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] ret_rd,
    input wire [`CPO_RET_SLOTS-1:0] ret_wen,
    input wire [`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] ret_wdata,
    output wire ret_any,
    output wire [`CPO_SIG_W-1:0] ret_sig
);

    localparam SIG_W = `CPO_SIG_W;
    localparam META_W = `CPO_RET_RD_W + 2;

    function [SIG_W-1:0] rotate_left;
        input [SIG_W-1:0] value;
        input integer amount;
        integer bit_index;
        begin
            rotate_left = {SIG_W{1'b0}};
            for (bit_index = 0; bit_index < SIG_W; bit_index = bit_index + 1) begin
                rotate_left[(bit_index+amount)%SIG_W] = value[bit_index];
            end
        end
    endfunction

    wire [`CPO_RET_SLOTS*SIG_W-1:0] slot_term;

    // Fold each slot into one word
    genvar slot;
    generate
        for (slot = 0; slot < `CPO_RET_SLOTS; slot = slot + 1) begin : g_slot
            // Rotations differ per field and per slot, because a field moved to another slot
            // or another field must change the signature.
            localparam integer PC_ROT = (11 * slot) % SIG_W;
            localparam integer DATA_ROT = (7 + 11 * slot) % SIG_W;
            localparam integer INSN_ROT = (3 + 13 * slot) % SIG_W;
            localparam integer META_ROT = (50 + 5 * slot) % SIG_W;

            wire [SIG_W-1:0] pc_word;
            wire [SIG_W-1:0] data_word;
            wire [SIG_W-1:0] insn_word;
            wire [SIG_W-1:0] meta_word;

            assign pc_word = ret_pc[slot*`CPO_RET_PC_W+:`CPO_RET_PC_W];
            assign data_word = ret_wdata[slot*`CPO_RET_DATA_W+:`CPO_RET_DATA_W];
            assign insn_word = {
                {(SIG_W - `CPO_RET_INSN_W) {1'b0}}, ret_insn[slot*`CPO_RET_INSN_W+:`CPO_RET_INSN_W]
            };
            assign meta_word = {
                {(SIG_W - META_W) {1'b0}},
                ret_valid[slot],
                ret_wen[slot],
                ret_rd[slot*`CPO_RET_RD_W+:`CPO_RET_RD_W]
            };

            // Drop slots that did not retire
            assign slot_term[slot*SIG_W+:SIG_W] = {SIG_W{ret_valid[slot]}} & (rotate_left(
                pc_word, PC_ROT
            ) ^ rotate_left(
                data_word, DATA_ROT
            ) ^ rotate_left(
                insn_word, INSN_ROT
            ) ^ rotate_left(
                meta_word, META_ROT
            ));
        end
    endgenerate

    // Combine the slots
    reg [SIG_W-1:0] sig_fold;
    integer fold_slot;
    always @* begin
        sig_fold = {SIG_W{1'b0}};
        for (fold_slot = 0; fold_slot < `CPO_RET_SLOTS; fold_slot = fold_slot + 1) begin
            sig_fold = sig_fold ^ slot_term[fold_slot*SIG_W+:SIG_W];
        end
    end

    assign ret_any = |ret_valid;
    assign ret_sig = sig_fold;

endmodule
