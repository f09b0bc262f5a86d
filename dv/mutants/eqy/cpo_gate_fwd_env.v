// Forwarding unit in its read pipeline's environment

`include "cpo_defs.vh"

module cpo_gate_fwd_env #(
    parameter LINES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(LINES)-1:0] head_index,
    input wire [LINES-1:0] line_valid,
    output wire [LINES-1:0] held_lines,
    input wire job_request,
    input wire [`CPO_FID_W-1:0] job_id,
    input wire [LINES-1:0] job_map,
    input wire [5:0] job_offset,
    input wire [`CPO_LEN_W-1:0] job_len,
    input wire [`CPO_SIZE_W-1:0] job_size,
    input wire [`CPO_BURST_W-1:0] job_burst,
    input wire ar_issue,
    input wire [`CPO_FID_W-1:0] ar_issue_id,
    input wire answer_load,
    input wire [`CPO_FID_W-1:0] answer_id,
    input wire [`CPO_LEN_W-1:0] answer_len,
    input wire [`CPO_RESP_W-1:0] answer_resp,
    output wire answer_busy,
    input wire drain_rd_en,
    input wire drain_rd_bank,
    output wire rd_en,
    output wire [$clog2(LINES)-1:0] rd_index,
    input wire [`CPO_LINE_BITS-1:0] rd_data,
    input wire [`CPO_LINE_BYTES-1:0] rd_valid,
    input wire [`CPO_FID_W-1:0] m_axi_rid,
    input wire [`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [`CPO_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    output wire [`CPO_FID_W-1:0] out_id,
    output wire [`CPO_DATA_W-1:0] out_data,
    output wire [`CPO_RESP_W-1:0] out_resp,
    output wire out_last,
    output wire out_valid,
    input wire out_ready
);

    wire job_free;

    // Allocate a job only while one is free, as the read pipeline does
    cpo_gate_fwd #(
        .LINES(LINES)
    ) u_fwd (
        .clk(clk),
        .rst_n(rst_n),
        .head_index(head_index),
        .line_valid(line_valid),
        .held_lines(held_lines),
        .job_alloc(job_request && job_free),
        .job_id(job_id),
        .job_map(job_map),
        .job_offset(job_offset),
        .job_len(job_len),
        .job_size(job_size),
        .job_burst(job_burst),
        .job_free(job_free),
        .ar_issue(ar_issue),
        .ar_issue_id(ar_issue_id),
        .answer_load(answer_load),
        .answer_id(answer_id),
        .answer_len(answer_len),
        .answer_resp(answer_resp),
        .answer_busy(answer_busy),
        .drain_rd_en(drain_rd_en),
        .drain_rd_bank(drain_rd_bank),
        .rd_en(rd_en),
        .rd_index(rd_index),
        .rd_data(rd_data),
        .rd_valid(rd_valid),
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready),
        .out_id(out_id),
        .out_data(out_data),
        .out_resp(out_resp),
        .out_last(out_last),
        .out_valid(out_valid),
        .out_ready(out_ready)
    );

endmodule
