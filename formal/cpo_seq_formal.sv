// Sequencer request proof

`include "cpo_defs.vh"

module cpo_seq_formal #(
    parameter int TMO_LOG = `CPO_TMO_LOG_MIN,
    parameter int RETRY_MAX = 7,
    parameter bit CHECK_PHASE_TIME = 1'b1,
    parameter bit CHECK_PHASE_COUNT = 1'b1,
    parameter bit CHECK_OFFLINE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic mode_req_valid,
    input logic [`CPO_MODE_W-1:0] mode_req_mode,
    input logic fault_clear,
    input logic [1:0] core_drain_ack,
    input logic [1:0] core_flush_ack,
    input logic chk_outstanding,
    input logic cmp_mismatch,
    input logic cmp_selftest_fail,
    input logic align_done,
    input logic align_fail,
    input logic [`CPO_IMG_W-1:0] align_fail_word,
    input logic ckpt_req,
    input logic ckpt_done,
    input logic ckpt_match,
    input logic [`CPO_IMG_W-1:0] ckpt_fail_word,
    input logic ckpt_restore_done,
    input logic restore_busy,
    input logic gate_empty,
    input logic gate_write_error,
    input logic log_fault,
    input logic [`CPO_CAUSE_W-1:0] log_fault_cause,
    input logic log_replaying,
    input logic [`CPO_RETRY_W-1:0] retry_limit,
    input logic [1:0] offline_req,
    input logic pick
);

    localparam int PHASE_MAX = (1 << TMO_LOG) + 4;

    // Phases a request may pass through: the operation ahead of it and its own, each with
    // every retry the limit allows
    localparam int STEPS_MAX = 2 * (6 * (RETRY_MAX + 1) + 6);
    localparam int STEPS_W = $clog2(STEPS_MAX + 2);
    localparam int PHASE_AGE_W = $clog2(PHASE_MAX + 2);

    wire mode_req_ready;
    wire clear_ready;
    wire cfg_load;
    wire drain_req_p;
    wire drain_req_c;
    wire flush_req_p;
    wire flush_req_c;
    wire lock_active;
    wire rep_record;
    wire chk_direct;
    wire chk_cut;
    wire irq_freeze;
    wire cmp_enable;
    wire gate_discard;
    wire align_start;
    wire [1:0] align_op;
    wire ckpt_start;
    wire ckpt_restore;
    wire rb_start;
    wire [`CPO_MODE_W-1:0] st_mode;
    wire [`CPO_PH_W-1:0] st_phase;
    wire st_queued;
    wire [`CPO_MODE_W-1:0] st_queued_mode;
    wire ev_ckpt;
    wire ev_rollback;
    wire ev_entry;
    wire ev_exit;
    wire fault_event;
    wire [`CPO_CAUSE_W-1:0] fault_cause;
    wire [31:0] fault_detail;
    wire [1:0] offline_ack;
    wire [1:0] offline_deny;
    wire [1:0] offline_isolate;
    wire [1:0] st_offline;
    wire [1:0] ev_offline_deny;
    logic retry_exceeded;

    cpo_seq dut (
        .clk(clk),
        .rst_n(rst_n),
        .mode_req_valid(mode_req_valid),
        .mode_req_mode(mode_req_mode),
        .mode_req_ready(mode_req_ready),
        .fault_clear(fault_clear),
        .clear_ready(clear_ready),
        .cfg_tmo_log({4{TMO_LOG[`CPO_TMO_LOG_W-1:0]}}),
        .cfg_tmo_written({2{TMO_LOG[`CPO_TMO_LOG_W-1:0]}}),
        .cfg_load(cfg_load),
        .core_drain_ack(core_drain_ack),
        .core_flush_ack(core_flush_ack),
        .drain_req_p(drain_req_p),
        .drain_req_c(drain_req_c),
        .flush_req_p(flush_req_p),
        .flush_req_c(flush_req_c),
        .offline_req(CHECK_OFFLINE ? offline_req : 2'b00),
        .offline_ack(offline_ack),
        .offline_deny(offline_deny),
        .offline_isolate(offline_isolate),
        .lock_active(lock_active),
        .rep_record(rep_record),
        .chk_direct(chk_direct),
        .chk_cut(chk_cut),
        .irq_freeze(irq_freeze),
        .cmp_enable(cmp_enable),
        .gate_discard(gate_discard),
        .chk_outstanding(chk_outstanding),
        .cmp_mismatch(cmp_mismatch),
        .cmp_selftest_fail(cmp_selftest_fail),
        .align_start(align_start),
        .align_op(align_op),
        .align_done(align_done),
        .align_fail(align_fail),
        .align_fail_word(align_fail_word),
        .ckpt_req(ckpt_req),
        .ckpt_start(ckpt_start),
        .ckpt_done(ckpt_done),
        .ckpt_match(ckpt_match),
        .ckpt_fail_word(ckpt_fail_word),
        .ckpt_restore(ckpt_restore),
        .ckpt_restore_done(ckpt_restore_done),
        .rb_start(rb_start),
        .retry_exceeded(retry_exceeded),
        .restore_busy(restore_busy),
        .gate_empty(gate_empty),
        .gate_write_error(gate_write_error),
        .log_fault(log_fault),
        .log_fault_cause(log_fault_cause),
        .log_replaying(log_replaying),
        .st_mode(st_mode),
        .st_phase(st_phase),
        .st_queued(st_queued),
        .st_queued_mode(st_queued_mode),
        .st_offline(st_offline),
        .ev_offline_deny(ev_offline_deny),
        .ev_ckpt(ev_ckpt),
        .ev_rollback(ev_rollback),
        .ev_entry(ev_entry),
        .ev_exit(ev_exit),
        .fault_event(fault_event),
        .fault_cause(fault_cause),
        .fault_detail(fault_detail)
    );

    // Reset in the first cycle only
    logic started = 1'b0;

    always @(posedge clk) started <= 1'b1;

    always @(*) begin
        if (!started) assume (!rst_n);
        else assume (rst_n);
    end

    // Register file rules
    always @(*) begin
        if (mode_req_valid) assume (mode_req_mode == `CPO_MODE_SPLIT || mode_req_mode == `CPO_MODE_LOCK);
        if (fault_clear) assume (clear_ready);
    end

    // Retry count kept by the checkpoint unit
    // A match commits the cycle after ckpt_done unless a rollback starts then, so a
    // comparator mismatch flagged with ckpt_done still counts against the limit.
    logic [`CPO_RETRY_W:0] retry_count;
    logic [`CPO_RETRY_W:0] retry_count_next;
    logic [`CPO_RETRY_W-1:0] retry_limit_q;
    logic commit_wait;
    logic exceeded_reg;
    wire commit = commit_wait && !rb_start;

    always @(posedge clk) begin
        retry_limit_q <= retry_limit;
        assume (retry_limit <= RETRY_MAX);
        if (started) assume (retry_limit == retry_limit_q);
    end

    always @(*) begin
        retry_count_next = retry_count;
        if (!lock_active || commit) retry_count_next = '0;
        else if (rb_start && (retry_count <= RETRY_MAX)) retry_count_next = retry_count + 1'b1;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            retry_count <= '0;
            commit_wait <= 1'b0;
            exceeded_reg <= 1'b0;
        end else begin
            retry_count <= retry_count_next;
            commit_wait <= (st_phase == `CPO_PH_CK_COMPARE) && ckpt_done && ckpt_match;
            exceeded_reg <= retry_count_next > {1'b0, retry_limit};
        end
    end

    assign retry_exceeded = exceeded_reg;

    // Track one request, chosen freely
    wire take = mode_req_valid && mode_req_ready;
    logic track_valid;
    logic track_first;
    logic track_queued;
    logic [`CPO_MODE_W-1:0] track_mode;
    logic [STEPS_W-1:0] track_steps;
    logic [`CPO_PH_W-1:0] phase_q;
    logic [PHASE_AGE_W-1:0] phase_age;
    wire queued_now = track_first ? st_queued : (track_queued && st_queued);
    wire track_done = track_valid && ((st_mode == `CPO_MODE_FAULT) ||
        (!queued_now && (st_mode == track_mode)));

    always @(posedge clk) begin
        if (!rst_n) begin
            track_valid <= 1'b0;
            track_first <= 1'b0;
            track_queued <= 1'b0;
            track_mode <= `CPO_MODE_SPLIT;
            track_steps <= '0;
        end else if (!track_valid || track_done) begin
            track_valid <= take && pick;
            track_first <= 1'b1;
            track_queued <= 1'b0;
            track_mode <= mode_req_mode;
            track_steps <= '0;
        end else begin
            track_first <= 1'b0;
            track_queued <= queued_now;
            if ((st_phase != phase_q) && (track_steps <= STEPS_MAX)) track_steps <= track_steps + 1'b1;
        end
    end

    // Time spent in the current phase since the request was taken
    wire [PHASE_AGE_W-1:0] phase_age_now = ((st_phase == phase_q) && !track_first) ?
        phase_age + 1'b1 : '0;

    always @(posedge clk) begin
        phase_q <= st_phase;
        phase_age <= (phase_age_now > PHASE_MAX) ? PHASE_MAX[PHASE_AGE_W-1:0] : phase_age_now;
    end

    // Each phase of a pending request ends within its timeout
    always @(*) begin
        if (CHECK_PHASE_TIME && started && rst_n && track_valid && !track_done)
            assert (phase_age_now < PHASE_MAX);
    end

    // Invariants that make the phase timing inductive
    logic settled;
    wire pending = track_valid && !track_done;
    wire waiting_phase = (st_phase != `CPO_PH_SPLIT) && (st_phase != `CPO_PH_LOCK) &&
        (st_phase != `CPO_PH_FAULT) && (st_phase != `CPO_PH_EN_RELEASE) &&
        (st_phase != `CPO_PH_CK_RELEASE) && (st_phase != `CPO_PH_RB_RELEASE) &&
        (st_phase != `CPO_PH_EX_RELEASE) && (st_phase != `CPO_PH_FC_RELEASE);
    wire fault_phase = (st_phase == `CPO_PH_FAULT) || (st_phase == `CPO_PH_FC_DRAIN) ||
        (st_phase == `CPO_PH_FC_FLUSH) || (st_phase == `CPO_PH_FC_WRITE) ||
        (st_phase == `CPO_PH_FC_RELEASE);

    wire compare_phase = (st_phase == `CPO_PH_EN_RELEASE) || (st_phase == `CPO_PH_LOCK) ||
        (st_phase == `CPO_PH_CK_DRAIN) || (st_phase == `CPO_PH_CK_COMPARE) ||
        (st_phase == `CPO_PH_CK_RELEASE) || (st_phase == `CPO_PH_RB_RELEASE);
    wire exit_phase = (st_phase == `CPO_PH_LOCK) || (st_phase == `CPO_PH_CK_DRAIN) ||
        (st_phase == `CPO_PH_CK_COMPARE) || (st_phase == `CPO_PH_RB_FLUSH) ||
        (st_phase == `CPO_PH_RB_RESTORE) || (st_phase == `CPO_PH_RB_RELEASE) ||
        (st_phase == `CPO_PH_EX_FLUSH) || (st_phase == `CPO_PH_EX_WRITE);

    wire entry_phase = (st_phase == `CPO_PH_EN_DRAIN) || (st_phase == `CPO_PH_EN_FLUSH) ||
        (st_phase == `CPO_PH_EN_COPY);

    always @(posedge clk) settled <= rst_n && started;

    // Mode shown in each phase
    logic [`CPO_MODE_W-1:0] expected_mode;

    always @(*) begin
        case (st_phase)
            `CPO_PH_SPLIT, `CPO_PH_EN_DRAIN, `CPO_PH_EN_FLUSH, `CPO_PH_EN_COPY, `CPO_PH_EN_VERIFY,
            `CPO_PH_EX_RELEASE, `CPO_PH_FC_RELEASE:
            expected_mode = `CPO_MODE_SPLIT;
            `CPO_PH_FAULT, `CPO_PH_FC_DRAIN, `CPO_PH_FC_FLUSH, `CPO_PH_FC_WRITE:
            expected_mode = `CPO_MODE_FAULT;
            default: expected_mode = `CPO_MODE_LOCK;
        endcase
    end

    always @(*) begin
        if ((CHECK_PHASE_TIME || CHECK_OFFLINE) && settled && rst_n) begin
            assert (dut.tmo_mask_reg == (1 << TMO_LOG));
            assert (dut.tmo_count_reg <= (1 << TMO_LOG));
            assert (st_phase <= `CPO_PH_FC_RELEASE);
            assert (st_mode == expected_mode);
            if (dut.exit_active_reg) assert (st_mode == `CPO_MODE_LOCK);
            if (st_mode == `CPO_MODE_LOCK) assert (lock_active);
            if (lock_active) assert ((st_mode == `CPO_MODE_LOCK) || (st_phase == `CPO_PH_FAULT));
            if (cmp_enable) assert (compare_phase);
            if (dut.exit_active_reg) assert (exit_phase);
            if ((st_phase == `CPO_PH_EX_FLUSH) || (st_phase == `CPO_PH_EX_WRITE))
                assert (dut.exit_active_reg);
            if (pending) begin
                assert (!fault_phase);
                assert ((track_mode == `CPO_MODE_SPLIT) || (track_mode == `CPO_MODE_LOCK));
                if (queued_now) assert (st_queued_mode == track_mode);
                if (!queued_now && (track_mode == `CPO_MODE_SPLIT))
                    assert (dut.exit_active_reg || (st_phase == `CPO_PH_EX_RELEASE));
                if (!queued_now && (track_mode == `CPO_MODE_LOCK)) assert (!dut.exit_active_reg);
                if (!queued_now && (track_mode == `CPO_MODE_LOCK) && (st_mode == `CPO_MODE_SPLIT))
                    assert (entry_phase);
                if (waiting_phase) assert (phase_age_now <= dut.tmo_count_reg);
                if (!waiting_phase && (st_phase != `CPO_PH_LOCK)) assert (phase_age_now == '0);
                if ((st_phase == `CPO_PH_LOCK) && (phase_age_now != '0)) begin
                    assert (dut.exit_active_reg);
                    assert (phase_age_now <= dut.tmo_count_reg);
                end
            end
        end
    end

    // The request ends in its mode or in fault after a bounded number of phases
    always @(*) begin
        if (CHECK_PHASE_COUNT && started && rst_n && track_valid) assert (track_steps <= STEPS_MAX);
    end

    // Follow one accepted offline request until its ack or deny
    localparam int OFFLINE_LIMIT = (1 << TMO_LOG);
    localparam int OFFLINE_BOUND = 2 * OFFLINE_LIMIT + 3;
    localparam int OFFLINE_AGE_W = $clog2(OFFLINE_BOUND + 2);

    logic offline_pending;
    logic offline_track_core;
    logic [OFFLINE_AGE_W-1:0] offline_age;
    logic [1:0] offline_refuse_q;
    wire offline_answered = offline_ack[offline_track_core] || offline_deny[offline_track_core];
    wire offline_waiting = offline_pending && !offline_answered;
    wire offline_in_wait = (dut.offline_state_reg == dut.OFFLINE_DRAIN) ||
        (dut.offline_state_reg == dut.OFFLINE_FLUSH);

    always @(posedge clk) begin
        offline_refuse_q <= dut.offline_refuse;
        if (!rst_n) begin
            offline_pending <= 1'b0;
            offline_track_core <= 1'b0;
            offline_age <= '0;
        end else if (!offline_pending || offline_answered) begin
            offline_pending <= |dut.offline_accept;
            offline_track_core <= dut.offline_accept[1];
            offline_age <= 1;
        end else if (offline_age <= OFFLINE_BOUND) begin
            offline_age <= offline_age + 1'b1;
        end
    end

    always @(*) begin
        if (CHECK_OFFLINE && settled && rst_n) begin
            // An accepted request is answered within both waits and three cycles
            if (offline_waiting) assert (offline_age < OFFLINE_BOUND);

            // A refused request is denied in the next cycle
            assert ((offline_refuse_q & ~offline_deny) == 2'b00);

            // No mode change starts while a core counts as offline
            if (st_offline != 2'b00) begin
                assert (!dut.start_entry && !dut.start_exit && !dut.clear_start);
                assert (!mode_req_ready && !clear_ready);
            end

            // Invariants that make the proof inductive
            assert (dut.offline_state_reg <= dut.OFFLINE_RELEASE);
            assert ((offline_ack & offline_deny) == 2'b00);
            if (dut.offline_busy) begin
                assert ((st_phase == `CPO_PH_SPLIT) || (st_phase == `CPO_PH_FAULT));
                assert (!dut.queued_reg && !dut.cmp_enable_reg && !dut.exit_active_reg);
            end
            if (offline_in_wait) begin
                assert (dut.offline_mask_reg == OFFLINE_LIMIT);
                assert (dut.offline_count_reg <= OFFLINE_LIMIT);
                assert (dut.offline_flush_log_reg == TMO_LOG);
                assert (((offline_ack | offline_deny) & dut.offline_core_bit) == 2'b00);
            end
            if (offline_waiting) begin
                assert (offline_in_wait && (dut.offline_core_reg == offline_track_core));
                if (dut.offline_state_reg == dut.OFFLINE_DRAIN)
                    assert (offline_age == dut.offline_count_reg + 1'b1);
                else assert (offline_age <= OFFLINE_LIMIT + 2 + dut.offline_count_reg);
            end
        end
    end

endmodule
