// Gate read forwarding checks

`include "cpo_defs.vh"

module cpo_gate_fwd_sva (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_FWD_JOBS-1:0] own,
    input logic own_any,
    input logic own_ready,
    input logic [`CPO_FWD_JOBS-1:0] job_valid_reg,
    input logic job_alloc,
    input logic job_free,
    input logic answer_load,
    input logic answer_valid_reg,
    input logic answer_send,
    input logic r_take,
    input logic m_axi_rvalid,
    input logic read_go,
    input logic drain_rd_en,
    input logic drain_rd_bank,
    input logic [1:0] pick_index_low
);

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    // Check one job at most owns a fabric beat
    a_one_owner :
    assert property ($onehot0(own));

    a_owner_merged :
    assert property (r_take && own_any |-> own_ready);

    // Check jobs and answers are taken only when free
    a_alloc_free :
    assert property (job_alloc |-> job_free);

    a_answer_alone :
    assert property (answer_load |-> !answer_valid_reg);

    a_answer_first :
    assert property (answer_send |-> !r_take);

    // Check the job never reads the bank the drain uses
    a_bank_free :
    assert property (read_go && drain_rd_en |-> drain_rd_bank != pick_index_low[0]);

    c_all_jobs :
    cover property (&job_valid_reg);
    c_owner_waits :
    cover property (m_axi_rvalid && own_any && !own_ready);
    c_bank_conflict :
    cover property (drain_rd_en && !read_go && !$stable(pick_index_low));

endmodule

bind cpo_gate_fwd cpo_gate_fwd_sva u_gate_fwd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .own(own),
    .own_any(own_any),
    .own_ready(own_ready),
    .job_valid_reg(job_valid_reg),
    .job_alloc(job_alloc),
    .job_free(job_free),
    .answer_load(answer_load),
    .answer_valid_reg(answer_valid_reg),
    .answer_send(answer_send),
    .r_take(r_take),
    .m_axi_rvalid(m_axi_rvalid),
    .read_go(read_go),
    .drain_rd_en(drain_rd_en),
    .drain_rd_bank(drain_rd_bank),
    .pick_index_low(pick_index_reg[1:0])
);
