// Device-read log checks

`include "cpo_defs.vh"

module cpo_log_sva #(
    parameter int ENTRIES = `CPO_LOG_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_RET_SLOTS-1:0] pri_ret_valid,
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
    input logic [$clog2(ENTRIES):0] replay_reg,
    input logic record_beat,
    input logic record,
    input logic full,
    input logic pend_valid_reg,
    input logic ar_pass,
    input logic head_device,
    input logic offer_ar_reg,
    input logic job_take_ar,
    input logic sel_log,
    input logic [1:0] job_state_reg,
    input logic [1:0] job_kind_reg
);

    localparam int IDS = 1 << `CPO_FID_W;
    localparam logic [1:0] JOB_IDLE = 2'd0;
    localparam logic [1:0] JOB_LOOK = 2'd1;
    localparam logic [1:0] KIND_DELIVER = 2'd0;
    localparam logic [1:0] KIND_DISCARD = 2'd3;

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

    int open_reads[IDS];
    logic [$clog2(ENTRIES):0] used;
    logic [$clog2(ENTRIES):0] used_seen;
    logic log_answer;
    logic fabric_answer;
    logic load_unretired;
    logic keep_expected;
    logic keep_seen;
    logic commit_seen;
    logic pending_seen;
    logic record_seen;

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
                    (((fabric_answer || (log_answer && (job_kind_reg == KIND_DELIVER))) &&
                      (s_axi_rid == id)) ? 1 : 0);
            end
        end
    end

    assign used = tail_reg - base_reg;

    // Follow the primary's newest device load from its issue or replay to its retirement
    always @(posedge clk) begin
        if (!rst_n || !lock_active) begin
            load_unretired <= 1'b0;
        end else if ((ar_pass && head_device) || (job_take_ar && !gate_discard)) begin
            load_unretired <= 1'b1;
        end else if (|pri_ret_valid) begin
            load_unretired <= 1'b0;
        end
    end

    // Remember each commit and the entry it should keep
    assign keep_expected = load_unretired && (used != 0) && !pend_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            commit_seen <= 1'b0;
            pending_seen <= 1'b0;
            record_seen <= 1'b0;
            keep_seen <= 1'b0;
            used_seen <= '0;
        end else begin
            commit_seen <= epoch_commit && lock_active;
            pending_seen <= pend_valid_reg;
            record_seen <= record;
            keep_seen <= keep_expected;
            used_seen <= used;
        end
    end

    // Check the pointer order
    a_used_range :
    assert property (used <= ENTRIES);

    a_deliver_order :
    assert property ((deliver_reg - base_reg) <= used);

    a_replay_order :
    assert property ((replay_reg - base_reg) <= used);

    a_never_overfull :
    assert property (!(record_beat && full));

    // Check the commit rule
    a_commit_keeps_waiting :
    assert property (commit_seen && !pending_seen |-> used == (keep_seen ? 1 : 0));

    a_commit_behind_fabric :
    assert property (commit_seen && pending_seen |-> used == (record_seen ? 1 : 0));

    a_commit_only_frees :
    assert property (commit_seen |-> used <= used_seen + (record_seen ? 1 : 0));

    // Check responses never wait for a commit
    a_deliver_at_once :
    assert property ((job_state_reg == JOB_IDLE) && (deliver_reg != tail_reg) |=>
        job_state_reg == JOB_LOOK);

    a_request_when_full :
    assert property (disable iff ($sampled(reset_recent)) log_ckpt_req |-> $past(full));

    // Check the read data handshake toward the gate
    a_r_hold :
    assert property (disable iff ($sampled(reset_recent)) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
    ));

    a_ar_hold :
    assert property (disable iff ($sampled(reset_recent)) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid));

    // Check a log answer never overtakes an older read of its ID
    a_answer_order :
    assert property (log_answer |->
        open_reads[s_axi_rid] == ((job_kind_reg == KIND_DELIVER) ? 1 : 0));

    // Check replays and discarded reads stay off the fabric
    a_replay_off_fabric :
    assert property (m_axi_arvalid && !offer_ar_reg && head_device && lock_active |->
        !log_replaying && !gate_discard);

    a_device_single_beat :
    assert property (s_axi_arvalid && lock_active && !s_axi_arcache[`CPO_CACHE_MODIFIABLE] |->
        s_axi_arlen == '0);

    // Check status outputs
    a_fault_pulse :
    assert property (log_fault |=> !log_fault);

    a_fault_cause :
    assert property (log_fault |-> (log_fault_cause == `CPO_CAUSE_REPLAY_DIVERGE) ||
        (log_fault_cause == `CPO_CAUSE_REPLAY_UNUSED));

    a_replaying_in_lock :
    assert property (log_replaying |-> lock_active);

    a_request_in_lock :
    assert property (disable iff ($sampled(reset_recent)) log_ckpt_req |-> $past(lock_active));

    a_reset_closed :
    assert property (disable iff (1'b0) !rst_n |=> !s_axi_arready && !s_axi_rvalid);

    a_outputs_known :
    assert property (!$isunknown(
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
    cover property (log_answer && log_replaying);

    c_diverge :
    cover property (log_fault && (log_fault_cause == `CPO_CAUSE_REPLAY_DIVERGE));

    c_room_low :
    cover property (!log_room);

    c_commit_keep :
    cover property (epoch_commit && lock_active && keep_expected && (used > 1));

    c_commit_free :
    cover property (epoch_commit && lock_active && !load_unretired && (used != 0));

    c_commit_in_flight :
    cover property (epoch_commit && lock_active && pend_valid_reg);

    c_discard_answer :
    cover property (log_answer && (job_kind_reg == KIND_DISCARD));

endmodule

bind cpo_log cpo_log_sva #(
    .ENTRIES(ENTRIES)
) u_log_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pri_ret_valid(pri_ret_valid),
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
    .replay_reg(replay_reg),
    .record_beat(record_beat),
    .record(record),
    .full(full),
    .pend_valid_reg(pend_valid_reg),
    .ar_pass(ar_pass),
    .head_device(head_device),
    .offer_ar_reg(offer_ar_reg),
    .job_take_ar(job_take_ar),
    .sel_log(sel_log),
    .job_state_reg(job_state_reg),
    .job_kind_reg(job_kind_reg)
);
