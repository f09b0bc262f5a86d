// Retire signature assertions

`include "cpo_defs.vh"

module cpo_ret_sig_sva (
    input logic [`CPO_RET_SLOTS-1:0] ret_valid,
    input logic [`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] ret_pc,
    input logic [`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] ret_insn,
    input logic [`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] ret_rd,
    input logic [`CPO_RET_SLOTS-1:0] ret_wen,
    input logic [`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] ret_wdata,
    input logic ret_any,
    input logic [`CPO_SIG_W-1:0] ret_sig
);

    localparam int SIG_W = `CPO_SIG_W;

    logic [SIG_W-1:0] expected_sig;

    // Place each retired bit at its own rotated position
    function automatic void fold_field(ref logic [SIG_W-1:0] sig, input logic [SIG_W-1:0] value,
                                       input int width, input int rotation);
        for (int bit_index = 0; bit_index < width; bit_index++) begin
            if (value[bit_index]) begin
                sig[(bit_index+rotation)%SIG_W] ^= 1'b1;
            end
        end
    endfunction

    always_comb begin
        expected_sig = '0;
        for (int slot = 0; slot < `CPO_RET_SLOTS; slot++) begin
            if (ret_valid[slot]) begin
                fold_field(expected_sig, ret_pc[slot*`CPO_RET_PC_W+:`CPO_RET_PC_W], `CPO_RET_PC_W,
                           11 * slot);
                fold_field(expected_sig, ret_wdata[slot*`CPO_RET_DATA_W+:`CPO_RET_DATA_W],
                           `CPO_RET_DATA_W, 7 + 11 * slot);
                fold_field(expected_sig, SIG_W'(ret_insn[slot*`CPO_RET_INSN_W+:`CPO_RET_INSN_W]),
                           `CPO_RET_INSN_W, 3 + 13 * slot);
                fold_field(expected_sig, SIG_W'({
                           1'b1, ret_wen[slot], ret_rd[slot*`CPO_RET_RD_W+:`CPO_RET_RD_W]}),
                           `CPO_RET_RD_W + 2, 50 + 5 * slot);
            end
        end
    end

    // Check the signature after inputs settle
    always_comb begin
        a_sig_matches : assert final (ret_sig == expected_sig);
        a_zero_when_idle : assert final (ret_any || ret_sig == '0);
        a_any_valid : assert final (ret_any == |ret_valid);
    end

endmodule

bind cpo_ret_sig cpo_ret_sig_sva u_cpo_ret_sig_sva (
    .ret_valid(ret_valid),
    .ret_pc(ret_pc),
    .ret_insn(ret_insn),
    .ret_rd(ret_rd),
    .ret_wen(ret_wen),
    .ret_wdata(ret_wdata),
    .ret_any(ret_any),
    .ret_sig(ret_sig)
);
