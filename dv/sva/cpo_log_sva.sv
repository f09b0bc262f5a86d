// Device-read log checks

`include "cpo_defs.vh"

module cpo_log_sva #(
    parameter int ENTRIES = `CPO_LOG_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_FID_W-1:0] s_axi_arid,
    input logic [`CPO_LEN_W-1:0] s_axi_arlen,
    input logic [`CPO_CACHE_W-1:0] s_axi_arcache,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [`CPO_FID_W-1:0] s_axi_rid,
    input logic [`CPO_DATA_W-1:0] s_axi_rdata,
    input logic [`CPO_RESP_W-1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [`CPO_FID_W-1:0] m_axi_arid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rready,
    input logic lock_active,
    input logic gate_discard,
    input logic epoch_commit,
    input logic log_room,
    input logic log_ckpt_req,
    input logic log_replaying,
    input logic log_fault,
    input logic [`CPO_CAUSE_W-1:0] log_fault_cause,
    input logic [$clog2(ENTRIES):0] base_reg,
    input logic [$clog2(ENTRIES):0] tail_reg,
    input logic [$clog2(ENTRIES):0] deliver_reg,
    input logic [$clog2(ENTRIES):0] answered_reg,
    input logic [$clog2(ENTRIES):0] replay_reg,
    input logic record_beat,
    input logic full,
    input logic ar_pass,
    input logic head_device,
    input logic offer_ar_reg,
    input logic sel_log,
    input logic [1:0] job_kind_reg
);

    localparam int IDS = 1 << `CPO_FID_W;

    int open_reads[IDS];
    logic [$clog2(ENTRIES):0] used;
    logic log_answer;
    logic fabric_answer;

    assign log_answer = sel_log && s_axi_rvalid && s_axi_rready;
    assign fabric_answer = !sel_log && s_axi_rvalid && s_axi_rready && s_axi_rlast;

    // Count reads sent on and not yet answered per ID, independently of the design
    // A recorded device read stays open until the log hands its response over.
    always @(posedge clk) begin
        if (!rst_n) begin
            foreach (open_reads[id]) open_reads[id] <= 0;
        end else begin
            for (int id = 0; id < IDS; id++) begin
                open_reads[id] <= open_reads[id] + ((ar_pass && (m_axi_arid == id)) ? 1 : 0) -
                    (((fabric_answer || (log_answer && (job_kind_reg == 2'd0))) &&
                      (s_axi_rid == id)) ? 1 : 0);
            end
        end
    end

    assign used = tail_reg - base_reg;

    // Check the pointer order
    a_used_range :
    assert property (@(posedge clk) disable iff (!rst_n) used <= ENTRIES);

    a_deliver_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((deliver_reg - base_reg) <= used) && ((answered_reg - base_reg) <= used));

    a_replay_order :
    assert property (@(posedge clk) disable iff (!rst_n) (replay_reg - base_reg) <= used);

    a_never_overfull :
    assert property (@(posedge clk) disable iff (!rst_n) !(record_beat && full));

    // Check the read data handshake toward the gate
    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
            $stable(
        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
    ));

    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
        m_axi_arid
    ));

    // Check a log answer never overtakes an older read of its ID
    a_answer_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        log_answer |-> open_reads[s_axi_rid] == ((job_kind_reg == 2'd0) ? 1 : 0));

    // Check replays stay off the fabric
    a_replay_off_fabric :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid && !offer_ar_reg && head_device && lock_active |-> !log_replaying);

    a_device_single_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_arvalid && lock_active && !s_axi_arcache[`CPO_CACHE_MODIFIABLE] |->
            s_axi_arlen == '0);

    // Check status outputs
    a_fault_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) log_fault |=> !log_fault);

    a_fault_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        log_fault |-> (log_fault_cause == `CPO_CAUSE_REPLAY_DIVERGE) ||
            (log_fault_cause == `CPO_CAUSE_REPLAY_UNUSED));

    a_replaying_in_lock :
    assert property (@(posedge clk) disable iff (!rst_n) log_replaying |-> lock_active);

    a_request_in_lock :
    assert property (@(posedge clk) disable iff (!rst_n) log_ckpt_req |-> $past(lock_active));

    a_reset_closed :
    assert property (@(posedge clk) !rst_n |-> !s_axi_arready && !s_axi_rvalid);

    a_outputs_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {
            log_room,
            log_ckpt_req,
            log_replaying,
            log_fault,
            s_axi_rvalid,
            s_axi_arready,
            m_axi_arvalid,
            m_axi_rready
        }
    ));

    c_replay :
    cover property (@(posedge clk) disable iff (!rst_n)
        sel_log && s_axi_rvalid && s_axi_rready && log_replaying);

    c_diverge :
    cover property (@(posedge clk) disable iff (!rst_n)
        log_fault && (log_fault_cause == `CPO_CAUSE_REPLAY_DIVERGE));

    c_room_low :
    cover property (@(posedge clk) disable iff (!rst_n) !log_room);

endmodule

bind cpo_log cpo_log_sva #(
    .ENTRIES(ENTRIES)
) u_log_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_arid(s_axi_arid),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arcache(s_axi_arcache),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .m_axi_arid(m_axi_arid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready(m_axi_rready),
    .lock_active(lock_active),
    .gate_discard(gate_discard),
    .epoch_commit(epoch_commit),
    .log_room(log_room),
    .log_ckpt_req(log_ckpt_req),
    .log_replaying(log_replaying),
    .log_fault(log_fault),
    .log_fault_cause(log_fault_cause),
    .base_reg(base_reg),
    .tail_reg(tail_reg),
    .deliver_reg(deliver_reg),
    .answered_reg(answered_reg),
    .replay_reg(replay_reg),
    .record_beat(record_beat),
    .full(full),
    .ar_pass(ar_pass),
    .head_device(head_device),
    .offer_ar_reg(offer_ar_reg),
    .sel_log(sel_log),
    .job_kind_reg(job_kind_reg)
);
