// Gate read forwarding checks

`include "cpo_defs.vh"

module cpo_gate_fwd_sva #(
    parameter int LINES = `CPO_LINES
) (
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
    input logic [1:0] pick_index_low,
    input logic order_valid,
    input logic [$clog2(`CPO_FWD_JOBS)-1:0] order_job,
    input logic [`CPO_FWD_JOBS-1:0] head_job_reg,
    input logic [LINES-1:0] order_map,
    input logic [$clog2(LINES)-1:0] head_index,
    input logic pick_go,
    input logic [$clog2(LINES)-1:0] pick_next
);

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

    // Check the one-hot head names the queue's head job
    a_head_job :
    assert property (head_job_reg == (order_valid ? (`CPO_FWD_JOBS'(1) << order_job) : '0));

    // Check each pick takes the first matched line counting from the head
    // The RTL marks the lines from the head a cycle late, so this also checks that the lag never
    // changes a pick.
    function automatic int first_from_head(input logic [LINES-1:0] map,
                                           input logic [$clog2(LINES)-1:0] head);
        for (int step = 0; step < LINES; step++) begin
            if (map[(int'(head) + step) % LINES]) return (int'(head) + step) % LINES;
        end
        return -1;
    endfunction

    a_pick_from_head :
    assert property (pick_go |-> int'(pick_next) == first_from_head(order_map, head_index));

    c_all_jobs :
    cover property (&job_valid_reg);
    c_owner_waits :
    cover property (m_axi_rvalid && own_any && !own_ready);
    c_bank_conflict :
    cover property (disable iff ($sampled(reset_recent)) drain_rd_en && !read_go && !$stable(pick_index_low));

endmodule

bind cpo_gate_fwd cpo_gate_fwd_sva #(
    .LINES(LINES)
) u_gate_fwd_sva (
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
    .pick_index_low(pick_index_reg[1:0]),
    .order_valid(order_valid),
    .order_job(order_job),
    .head_job_reg(head_job_reg),
    .order_map(order_map),
    .head_index(head_index),
    .pick_go(pick_go),
    .pick_next(upper_any ? upper_index : lower_index)
);
