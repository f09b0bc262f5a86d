// Epoch commit checks

`include "cpo_defs.vh"

module cpo_commit_props_sva #(
    parameter int ROLLBACK_EXTRA = 6,
    parameter int CLEAR_MIN = 6
) (
    input logic clk,
    input logic rst_n,
    input logic epoch_commit,
    input logic lock_active,
    input logic gate_discard,
    input logic cfg_load,
    input logic ckpt_start,
    input logic rb_start,
    input logic ckpt_abort,
    input logic fault_event,
    input logic cmp_mismatch,
    input logic [`CPO_PH_W-1:0] st_phase,
    input logic [`CPO_IMG_W-1:0] cfg_img_words,
    input logic [1:0] core_drain_req,
    input logic [1:0] core_drain_ack,
    input logic [1:0] core_flush_req,
    input logic [1:0] core_flush_ack,
    input logic drain_req_p,
    input logic [1:0] ck_st_valid,
    input logic [1:0] ck_st_ready,
    input logic [1:0] ck_st_write,
    input logic [2*`CPO_ST_ADDR_W-1:0] ck_st_addr,
    input logic [1:0] ck_st_rvalid,
    input logic [2*`CPO_ST_DATA_W-1:0] ck_st_rdata
);

    // Hold look-back checks off just after reset
    logic reset_recent;

    cpo_sva_reset_guard #(
        .LOOK_BACK(1)
    ) u_reset_guard (
        .clk(clk),
        .rst_n(rst_n),
        .reset_recent(reset_recent)
    );

    localparam int DW = `CPO_ST_DATA_W;
    localparam int SW = `CPO_ST_ADDR_W;
    localparam int WORDS = `CPO_IMG_MAX;

    // Read addresses in flight, tagged with the checkpoint that issued them
    typedef struct packed {
        logic current;
        logic [SW-1:0] addr;
    } read_tag_t;

    read_tag_t reads_p[$];
    read_tag_t reads_c[$];

    // Words of the current checkpoint
    logic [WORDS-1:0] got_p;
    logic [WORDS-1:0] got_c;
    logic [DW-1:0] value_p[WORDS];
    logic [DW-1:0] value_c[WORDS];
    logic [`CPO_IMG_W-1:0] words;
    logic open;
    logic committed;
    logic committed_before;
    logic mismatch_seen;
    logic cancel_seen;
    logic fault_seen;
    read_tag_t head;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            reads_p.delete();
            reads_c.delete();
            got_p <= '0;
            got_c <= '0;
            words <= '0;
            open <= 1'b0;
            committed <= 1'b0;
            committed_before <= 1'b0;
            mismatch_seen <= 1'b0;
            cancel_seen <= 1'b0;
            fault_seen <= 1'b0;
        end else begin
            // Record answers in request order
            if (ck_st_rvalid[0] && (reads_p.size() != 0)) begin
                head = reads_p.pop_front();
                if (head.current && !ckpt_start && !got_p[head.addr]) begin
                    got_p[head.addr] <= 1'b1;
                    value_p[head.addr] <= ck_st_rdata[0*DW+:DW];
                end
            end
            if (ck_st_rvalid[1] && (reads_c.size() != 0)) begin
                head = reads_c.pop_front();
                if (head.current && !ckpt_start && !got_c[head.addr]) begin
                    got_c[head.addr] <= 1'b1;
                    value_c[head.addr] <= ck_st_rdata[1*DW+:DW];
                end
            end

            // Mark reads of an older checkpoint
            if (ckpt_start) begin
                foreach (reads_p[i]) reads_p[i].current = 1'b0;
                foreach (reads_c[i]) reads_c[i].current = 1'b0;
            end
            if (ck_st_valid[0] && ck_st_ready[0] && !ck_st_write[0])
                reads_p.push_back('{current: !ckpt_start, addr: ck_st_addr[0*SW+:SW]});
            if (ck_st_valid[1] && ck_st_ready[1] && !ck_st_write[1])
                reads_c.push_back('{current: !ckpt_start, addr: ck_st_addr[1*SW+:SW]});

            if (epoch_commit) committed_before <= 1'b1;
            if (ckpt_start) begin
                got_p <= '0;
                got_c <= '0;
                words <= cfg_img_words;
                open <= 1'b1;
                committed <= 1'b0;
                mismatch_seen <= cmp_mismatch;
                cancel_seen <= rb_start || ckpt_abort;
                fault_seen <= fault_event;
            end else begin
                if (epoch_commit) committed <= 1'b1;
                if (cmp_mismatch) mismatch_seen <= 1'b1;
                if (rb_start || ckpt_abort) cancel_seen <= 1'b1;
                if (fault_event) fault_seen <= 1'b1;
            end
        end
    end

    // Every word of the image read from both cores and equal
    function automatic logic image_equal();
        image_equal = 1'b1;
        for (int word = 0; word < WORDS; word++) begin
            if (word < words)
                if (!got_p[word] || !got_c[word] || (value_p[word] != value_c[word])) image_equal = 1'b0;
        end
    endfunction

    // Cores held drained, and flushed, since their acks
    logic [1:0] drained;
    logic [1:0] flushed;
    logic commit_quiet;
    logic lock_q;
    logic discard_q;
    logic discard_by_fault;
    int discard_age;

    always_ff @(posedge clk) begin
        lock_q <= rst_n && lock_active;
        discard_q <= rst_n && gate_discard;
        if (!rst_n) begin
            drained <= 2'b00;
            flushed <= 2'b00;
            commit_quiet <= 1'b0;
        end else begin
            for (int core = 0; core < 2; core++) begin
                drained[core] <= core_drain_req[core] && (drained[core] || core_drain_ack[core]);
                flushed[core] <= core_drain_req[core] && (flushed[core] ||
                    ((drained[core] || core_drain_ack[core]) && core_flush_req[core] &&
                     core_flush_ack[core]));
            end
            commit_quiet <= drain_req_p && (commit_quiet || (epoch_commit && drained[0]));
        end
        if (!rst_n || !gate_discard) begin
            discard_age <= 0;
            discard_by_fault <= 1'b0;
        end else begin
            discard_age <= discard_age + 1;
            if (st_phase == `CPO_PH_FAULT) discard_by_fault <= 1'b1;
        end
    end

    // A commit follows matching states
    a_commit_in_checkpoint :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit |-> open && !committed);

    a_commit_words_equal :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit |-> image_equal());

    a_commit_no_mismatch :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit |-> !mismatch_seen);

    a_commit_no_cancel :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit |-> !cancel_seen && !rb_start && !ckpt_abort);

    a_commit_no_fault :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit |-> !fault_seen && !fault_event);

    // Rules the gate relies on
    a_reset_controls_low :
    assert property (@(posedge clk) !rst_n |=>
        (!lock_active && !gate_discard && !epoch_commit && !cfg_load) [* 2]);

    a_commit_drained :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit |-> lock_active && !gate_discard && drained[0]);

    a_lock_rise_quiet :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        lock_active && !lock_q |-> !gate_discard && (&flushed));

    a_lock_fall_committed :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        !lock_active && lock_q |-> gate_discard || commit_quiet);

    a_discard_rise_in_lock :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        gate_discard && !discard_q |-> lock_active);

    a_discard_fall_quiet :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        !gate_discard && discard_q |-> &flushed);

    a_discard_rollback_length :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        !gate_discard && discard_q && !discard_by_fault |->
        discard_age >= int'(cfg_img_words) + ROLLBACK_EXTRA - 1);

    a_discard_fault_length :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        !gate_discard && discard_q && discard_by_fault |-> discard_age >= CLEAR_MIN - 1);

    a_cfg_load_split :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent)) cfg_load |-> !lock_active);

    c_commit :
    cover property (@(posedge clk) disable iff ($sampled(reset_recent))
        epoch_commit && committed_before);

endmodule

bind cpo_pair cpo_commit_props_sva u_commit_props_sva (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_commit(epoch_commit),
    .lock_active(lock_active),
    .gate_discard(gate_discard),
    .cfg_load(cfg_load),
    .ckpt_start(ckpt_start),
    .rb_start(rb_start),
    .ckpt_abort(ckpt_abort),
    .fault_event(fault_event),
    .cmp_mismatch(cmp_mismatch),
    .st_phase(st_phase),
    .cfg_img_words(cfg_img_words),
    .core_drain_req(core_drain_req),
    .core_drain_ack(core_drain_ack),
    .core_flush_req(core_flush_req),
    .core_flush_ack(core_flush_ack),
    .drain_req_p(drain_req_p),
    .ck_st_valid(ck_st_valid),
    .ck_st_ready(ck_st_ready),
    .ck_st_write(ck_st_write),
    .ck_st_addr(ck_st_addr),
    .ck_st_rvalid(ck_st_rvalid),
    .ck_st_rdata(ck_st_rdata)
);
