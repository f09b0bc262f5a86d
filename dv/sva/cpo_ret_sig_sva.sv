// Retire signature assertions

`include "cpo_defs.vh"

module cpo_ret_sig_sva (
    input logic clk,
    input logic rst_n,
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
    localparam int META_W = `CPO_RET_RD_W + 2;

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    logic [SIG_W-1:0] expected_sig;
    logic retire_known;

    // Place each retired bit at its own rotated position
    function automatic logic [SIG_W-1:0] fold_field(input logic [SIG_W-1:0] value, input int width,
                                                    input int rotation);
        logic [SIG_W-1:0] folded;
        folded = '0;
        for (int bit_index = 0; bit_index < width; bit_index++) begin
            if (value[bit_index]) begin
                folded[(bit_index+rotation)%SIG_W] ^= 1'b1;
            end
        end
        return folded;
    endfunction

    // Build the expected signature from the valid slots
    always_comb begin
        expected_sig = '0;
        retire_known = !$isunknown(ret_valid);
        for (int slot = 0; slot < `CPO_RET_SLOTS; slot++) begin
            if (ret_valid[slot] === 1'b1) begin
                retire_known &= !$isunknown(
                    {
                        ret_pc[slot*`CPO_RET_PC_W+:`CPO_RET_PC_W],
                        ret_insn[slot*`CPO_RET_INSN_W+:`CPO_RET_INSN_W],
                        ret_rd[slot*`CPO_RET_RD_W+:`CPO_RET_RD_W],
                        ret_wen[slot],
                        ret_wdata[slot*`CPO_RET_DATA_W+:`CPO_RET_DATA_W]
                    }
                );
                expected_sig ^= fold_field(
                    ret_pc[slot*`CPO_RET_PC_W+:`CPO_RET_PC_W], `CPO_RET_PC_W, 11 * slot
                );
                expected_sig ^= fold_field(
                    ret_wdata[slot*`CPO_RET_DATA_W+:`CPO_RET_DATA_W], `CPO_RET_DATA_W, 7 + 11 * slot
                );
                expected_sig ^= fold_field(
                    SIG_W'(ret_insn[slot*`CPO_RET_INSN_W+:`CPO_RET_INSN_W]),
                    `CPO_RET_INSN_W,
                    3 + 13 * slot
                );
                expected_sig ^= fold_field(
                    SIG_W'({
                        1'b1, ret_wen[slot], ret_rd[slot*`CPO_RET_RD_W+:`CPO_RET_RD_W]
                    }),
                    META_W,
                    50 + 5 * slot
                );
            end
        end
    end

    // Check the signature at the clock edge
    // The hash is combinational, so it is checked where the comparator samples it. Fields of a slot
    // that did not retire are free to be unknown.
    a_sig_matches :
    assert property (retire_known |-> ret_sig == expected_sig);

    a_zero_when_idle :
    assert property (ret_valid == '0 |-> ret_sig == '0);

    a_any_valid :
    assert property (!$isunknown(ret_valid) |-> ret_any == |ret_valid);

    c_full_beat :
    cover property (&ret_valid);

endmodule

// Bind through the replication unit, because the hash has no clock of its own
bind cpo_rep cpo_ret_sig_sva u_primary_sig_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ret_valid(u_primary_sig.ret_valid),
    .ret_pc(u_primary_sig.ret_pc),
    .ret_insn(u_primary_sig.ret_insn),
    .ret_rd(u_primary_sig.ret_rd),
    .ret_wen(u_primary_sig.ret_wen),
    .ret_wdata(u_primary_sig.ret_wdata),
    .ret_any(u_primary_sig.ret_any),
    .ret_sig(u_primary_sig.ret_sig)
);

bind cpo_rep cpo_ret_sig_sva u_checker_sig_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ret_valid(u_checker_sig.ret_valid),
    .ret_pc(u_checker_sig.ret_pc),
    .ret_insn(u_checker_sig.ret_insn),
    .ret_rd(u_checker_sig.ret_rd),
    .ret_wen(u_checker_sig.ret_wen),
    .ret_wdata(u_checker_sig.ret_wdata),
    .ret_any(u_checker_sig.ret_any),
    .ret_sig(u_checker_sig.ret_sig)
);
