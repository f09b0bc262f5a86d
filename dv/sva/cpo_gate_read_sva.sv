// Gate read address checks

`include "cpo_defs.vh"

module cpo_gate_read_sva #(
    parameter int LINES = `CPO_LINES
) (
    input logic clk,
    input logic rst_n,
    input logic r2_valid_reg,
    input logic r2_match,
    input logic r2_any_reg,
    input logic [LINES-1:0] r2_map,
    input logic [LINES-1:0] line_valid,
    input logic job_alloc,
    input logic job_free,
    input logic slot_load,
    input logic slot_free,
    input logic answer_load,
    input logic answer_busy,
    input logic ar_valid,
    input logic ar_ready,
    input logic lock_active,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic hold_reg,
    input logic [1:0] sel,
    input logic [1:0] sel_reg
);

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    // Check the match only names valid lines
    a_map_valid :
    assert property ((r2_map & ~line_valid) == '0);

    a_any_covers_match :
    assert property (r2_match |-> r2_any_reg);

    a_job_free :
    assert property (job_alloc |-> job_free && r2_match);

    a_slot_free :
    assert property (slot_load |-> slot_free);

    a_answer_free :
    assert property (answer_load |-> !answer_busy);

    // Check the chosen source stays until the fabric takes it
    a_source_held :
    assert property (hold_reg |-> sel == sel_reg);

    a_ar_held :
    assert property (ar_valid && !ar_ready |=> ar_valid);

    c_wait_for_job :
    cover property (r2_valid_reg && r2_match && !job_free);
    c_issue_with_job :
    cover property (job_alloc);

endmodule

bind cpo_gate_read cpo_gate_read_sva #(
    .LINES(LINES)
) u_gate_read_sva (
    .clk(clk),
    .rst_n(rst_n),
    .r2_valid_reg(r2_valid_reg),
    .r2_match(r2_match),
    .r2_any_reg(r2_any_reg),
    .r2_map(r2_map),
    .line_valid(line_valid),
    .job_alloc(job_alloc),
    .job_free(job_free),
    .slot_load(slot_load),
    .slot_free(slot_free),
    .answer_load(answer_load),
    .answer_busy(answer_busy),
    .ar_valid(ar_valid),
    .ar_ready(ar_ready),
    .lock_active(lock_active),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .hold_reg(hold_reg),
    .sel(sel),
    .sel_reg(sel_reg)
);
