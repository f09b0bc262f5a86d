// Pair phase sequencer

`include "cpo_defs.vh"

module cpo_seq (
    input wire clk,
    input wire rst_n,

    // Mode requests and fault clear
    input wire mode_req_valid,
    input wire [`CPO_MODE_W-1:0] mode_req_mode,
    output wire mode_req_ready,
    input wire fault_clear,
    output wire clear_ready,

    // Settings
    input wire [4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log,
    input wire [2*`CPO_TMO_LOG_W-1:0] cfg_tmo_written,
    output wire cfg_load,

    // Core handshakes
    input wire [1:0] core_drain_ack,
    input wire [1:0] core_flush_ack,
    output wire drain_req_p,
    output wire drain_req_c,
    output wire flush_req_p,
    output wire flush_req_c,

    // Offline handshakes
    input  wire [1:0] offline_req,
    output wire [1:0] offline_ack,
    output wire [1:0] offline_deny,
    output wire [1:0] offline_isolate,

    // Replicator, comparator and gate controls
    output wire lock_active,
    output wire rep_record,
    output wire chk_direct,
    output wire chk_cut,
    output wire irq_freeze,
    output wire cmp_enable,
    output wire gate_discard,
    input  wire chk_outstanding,
    input  wire cmp_mismatch,
    input  wire cmp_selftest_fail,

    // State transfers
    output wire align_start,
    output wire [1:0] align_op,
    input wire align_done,
    input wire align_fail,
    input wire [`CPO_IMG_W-1:0] align_fail_word,
    output wire boot_take,

    // Checkpoints
    input wire ckpt_req,
    output wire ckpt_start,
    input wire ckpt_done,
    input wire ckpt_match,
    input wire [`CPO_IMG_W-1:0] ckpt_fail_word,
    output wire ckpt_restore,
    input wire ckpt_restore_done,
    output wire rb_start,
    output wire ckpt_abort,
    input wire retry_exceeded,
    input wire restore_busy,

    // Gate and log status
    input wire gate_empty,
    input wire gate_write_error,
    input wire log_fault,
    input wire [`CPO_CAUSE_W-1:0] log_fault_cause,
    input wire log_replaying,

    // Status and events
    output wire [`CPO_MODE_W-1:0] st_mode,
    output wire [`CPO_PH_W-1:0] st_phase,
    output wire st_queued,
    output wire [`CPO_MODE_W-1:0] st_queued_mode,
    output wire [1:0] st_offline,
    output wire [1:0] ev_offline_deny,
    output wire ev_ckpt,
    output wire ev_rollback,
    output wire ev_entry,
    output wire ev_exit,
    output wire fault_event,
    output wire [`CPO_CAUSE_W-1:0] fault_cause,
    output wire [31:0] fault_detail
);

    localparam [1:0] ALIGN_ENTRY = 2'd0;
    localparam [1:0] ALIGN_EXIT = 2'd1;
    localparam [1:0] ALIGN_CLEAR = 2'd2;
    localparam TMO_COUNT_W = `CPO_TMO_LOG_MAX + 1;
    localparam DETAIL_W = 32;
    localparam [2:0] OFFLINE_IDLE = 3'd0;
    localparam [2:0] OFFLINE_DRAIN = 3'd1;
    localparam [2:0] OFFLINE_FLUSH = 3'd2;
    localparam [2:0] OFFLINE_HOLD = 3'd3;
    localparam [2:0] OFFLINE_RELEASE = 3'd4;

    // Phase, mode and request queue
    reg [`CPO_PH_W-1:0] phase_reg;
    reg [`CPO_PH_W-1:0] phase_next;
    reg [`CPO_MODE_W-1:0] mode_reg;
    reg [`CPO_MODE_W-1:0] mode_next;
    reg queued_reg;
    reg queued_next;
    reg [`CPO_MODE_W-1:0] queued_mode_reg;
    reg [`CPO_MODE_W-1:0] queued_mode_next;
    reg exit_active_reg;
    reg exit_active_next;
    reg gate_wait_reg;
    reg gate_wait_next;

    // Offline handshake, one core of the pair at a time
    reg [2:0] offline_state_reg;
    reg [2:0] offline_state_next;
    reg offline_core_reg;
    reg offline_core_next;
    reg [TMO_COUNT_W-1:0] offline_count_reg;
    reg [TMO_COUNT_W-1:0] offline_count_next;
    reg [TMO_COUNT_W-1:0] offline_mask_reg;
    reg [TMO_COUNT_W-1:0] offline_mask_next;
    reg [`CPO_TMO_LOG_W-1:0] offline_flush_log_reg;
    reg [`CPO_TMO_LOG_W-1:0] offline_flush_log_next;
    reg [1:0] offline_ack_reg;
    reg [1:0] offline_ack_next;
    reg [1:0] offline_deny_reg;
    reg [1:0] offline_timeout;
    reg [1:0] ev_offline_deny_reg;
    reg [1:0] drain_out_reg;
    reg [1:0] flush_out_reg;
    wire offline_busy;
    wire offline_pair_ok;
    wire offline_expired;
    wire [1:0] offline_window;
    wire [1:0] offline_seen;
    wire [1:0] offline_accept;
    wire [1:0] offline_refuse;
    wire [1:0] offline_deny_next;
    wire [1:0] offline_core_bit;
    wire [1:0] offline_drain_next;
    wire [1:0] offline_flush_next;

    // Core and replicator controls
    reg drain_req_p_reg;
    reg drain_req_p_next;
    reg drain_req_c_reg;
    reg drain_req_c_next;
    reg flush_req_p_reg;
    reg flush_req_p_next;
    reg flush_req_c_reg;
    reg flush_req_c_next;
    reg lock_active_reg;
    reg lock_active_next;
    reg rep_record_reg;
    reg rep_record_next;
    reg chk_direct_reg;
    reg chk_direct_next;
    reg chk_cut_reg;
    reg chk_cut_next;
    reg freeze_reg;
    reg freeze_next;
    reg irq_freeze_reg;
    reg cmp_enable_reg;
    reg cmp_enable_next;
    reg gate_discard_reg;
    reg gate_discard_next;
    reg chk_ack_low_reg;
    reg chk_ack_low_next;

    // Unit handshakes
    reg align_start_reg;
    reg align_start_next;
    reg [1:0] align_op_reg;
    reg [1:0] align_op_next;
    reg align_busy_reg;
    reg align_busy_next;
    reg align_pending_reg;
    reg align_pending_next;
    reg align_request;
    reg align_cancel;
    reg ckpt_start_reg;
    reg ckpt_start_next;
    reg ckpt_restore_reg;
    reg ckpt_restore_next;
    reg rb_start_reg;
    reg rb_start_next;
    reg ckpt_abort_reg;
    reg ckpt_abort_next;
    reg boot_take_reg;
    reg retry_check_reg;
    reg [DETAIL_W-1:0] rb_detail_reg;
    reg [DETAIL_W-1:0] rb_detail_next;

    // Events and fault record
    reg cfg_load_reg;
    reg cfg_load_next;
    reg ev_ckpt_reg;
    reg ev_ckpt_next;
    reg ev_rollback_reg;
    reg ev_rollback_next;
    reg ev_entry_reg;
    reg ev_entry_next;
    reg ev_exit_reg;
    reg ev_exit_next;
    reg fault_event_reg;
    reg fault_event_next;
    reg [`CPO_CAUSE_W-1:0] fault_cause_reg;
    reg [`CPO_CAUSE_W-1:0] fault_cause_next;
    reg [DETAIL_W-1:0] fault_detail_reg;
    reg [DETAIL_W-1:0] fault_detail_next;

    // Phase timer
    reg [TMO_COUNT_W-1:0] tmo_count_reg;
    reg [TMO_COUNT_W-1:0] tmo_count_next;
    reg [TMO_COUNT_W-1:0] tmo_mask_reg;
    reg [`CPO_TMO_LOG_W-1:0] tmo_log;
    reg timer_run;

    // Fault and rollback decisions
    reg fault_now;
    reg [`CPO_CAUSE_W-1:0] fault_cause_now;
    reg [DETAIL_W-1:0] fault_detail_now;
    reg [`CPO_CAUSE_W-1:0] tmo_cause;
    reg start_entry;
    reg start_exit;

    reg open_reg;
    wire request_take;
    wire request_pending;
    wire [`CPO_MODE_W-1:0] request_mode;
    wire lock_idle;
    wire exit_waiting;
    wire exit_from_ckpt;
    wire clear_start;
    wire steady;
    wire tmo_expired;
    wire align_own_done;
    wire state_mismatch;
    wire rollback_now;
    wire both_drained;
    wire both_flushed;
    wire [DETAIL_W-1:0] phase_detail;
    wire [1:0] current_class;

    // Map a phase to its timeout class
    function [1:0] phase_class;
        input [`CPO_PH_W-1:0] phase;
        begin
            case (phase)
                `CPO_PH_EN_DRAIN, `CPO_PH_CK_DRAIN, `CPO_PH_FC_DRAIN: phase_class = `CPO_TMO_DRAIN;
                `CPO_PH_EN_FLUSH, `CPO_PH_RB_FLUSH, `CPO_PH_EX_FLUSH, `CPO_PH_FC_FLUSH:
                phase_class = `CPO_TMO_FLUSH;
                `CPO_PH_SPLIT, `CPO_PH_LOCK: phase_class = `CPO_TMO_GATE;
                default: phase_class = `CPO_TMO_STATE;
            endcase
        end
    endfunction

    assign phase_detail  = {{(DETAIL_W - `CPO_PH_W) {1'b0}}, phase_reg};
    assign current_class = phase_class(phase_reg);
    assign both_drained  = &core_drain_ack;
    assign both_flushed  = &core_flush_ack;

    // Open the request port one cycle after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else begin
            open_reg <= 1'b1;
        end
    end

    // Accept requests unless one waits, the pair is in fault or a core is offline
    assign mode_req_ready = open_reg && !queued_reg && (mode_reg != `CPO_MODE_FAULT) &&
        !offline_busy;
    assign request_take = mode_req_valid && mode_req_ready;
    assign request_pending = queued_reg || request_take;
    assign request_mode = queued_reg ? queued_mode_reg : mode_req_mode;
    assign lock_idle = (phase_reg == `CPO_PH_LOCK) && !exit_active_reg;
    assign steady = (phase_reg == `CPO_PH_SPLIT) || lock_idle;

    // Run the timer in every waiting phase
    always @* begin
        case (phase_reg)
            `CPO_PH_SPLIT: timer_run = gate_wait_reg && !gate_empty;
            `CPO_PH_LOCK: timer_run = log_replaying;
            `CPO_PH_FAULT, `CPO_PH_EN_RELEASE, `CPO_PH_CK_RELEASE,
            `CPO_PH_RB_RELEASE, `CPO_PH_EX_RELEASE, `CPO_PH_FC_RELEASE:
            timer_run = 1'b0;
            default: timer_run = 1'b1;
        endcase
    end

    // Decode the limit from the current phase. The mask lags a phase change by one cycle,
    // which is harmless because the count restarts at zero and the smallest limit is 2^8.
    always @* begin
        case (current_class)
            `CPO_TMO_DRAIN: tmo_log = cfg_tmo_log[0*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
            `CPO_TMO_FLUSH: tmo_log = cfg_tmo_log[1*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
            `CPO_TMO_STATE: tmo_log = cfg_tmo_log[2*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
            default: tmo_log = cfg_tmo_log[3*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
        endcase
    end

    always @* begin
        case (current_class)
            `CPO_TMO_DRAIN: tmo_cause = `CPO_CAUSE_TMO_DRAIN;
            `CPO_TMO_FLUSH: tmo_cause = `CPO_CAUSE_TMO_FLUSH;
            `CPO_TMO_STATE: tmo_cause = `CPO_CAUSE_TMO_STATE;
            default: tmo_cause = `CPO_CAUSE_TMO_GATE;
        endcase
    end

    assign tmo_expired = timer_run && |(tmo_count_reg & tmo_mask_reg);

    // Count only the done pulse of the operation this sequencer started
    assign align_own_done = align_done && align_busy_reg && !align_pending_reg;

    // Detect fatal faults
    always @* begin
        fault_now = 1'b0;
        fault_cause_now = `CPO_CAUSE_NONE;
        fault_detail_now = phase_detail;

        // Count unit faults in fault mode too, because the gate keeps draining there. Such a
        // fault refuses a clear in its own cycle and the next, so the pair stays in fault.
        if (cmp_selftest_fail) begin
            fault_now = 1'b1;
            fault_cause_now = `CPO_CAUSE_SELFTEST;
        end else if (gate_write_error) begin
            fault_now = 1'b1;
            fault_cause_now = `CPO_CAUSE_WRITE_ERROR;
        end else if (log_fault) begin
            fault_now = 1'b1;
            fault_cause_now = log_fault_cause;
        end else if (phase_reg != `CPO_PH_FAULT) begin
            if ((phase_reg == `CPO_PH_EN_COPY) && align_own_done && align_fail) begin
                fault_now = 1'b1;
                fault_cause_now = `CPO_CAUSE_ENTRY_VERIFY;
                fault_detail_now = {{(DETAIL_W - `CPO_IMG_W) {1'b0}}, align_fail_word};
            end else if (retry_check_reg && retry_exceeded) begin
                fault_now = 1'b1;
                fault_cause_now = `CPO_CAUSE_RETRY_LIMIT;
                fault_detail_now = rb_detail_reg;
            end else if (tmo_expired) begin
                // Bound a replay that the program never finishes, because checkpoints
                // wait for it and so the unused-entry check at commit can't fire.
                fault_now = 1'b1;
                fault_cause_now = (phase_reg == `CPO_PH_LOCK) ? `CPO_CAUSE_REPLAY_UNUSED : tmo_cause;
            end
        end
    end

    // Refuse a clear in the cycle a fault is raised and the next, because the record takes
    // the fault only with fault_event. A clear taken then would drop the new fault unseen.
    assign clear_ready = (phase_reg == `CPO_PH_FAULT) && !fault_now && !fault_event_reg &&
        !offline_busy;

    // Detect rollback triggers
    assign state_mismatch = (phase_reg == `CPO_PH_CK_COMPARE) && ckpt_done && !ckpt_match;
    assign rollback_now = (cmp_enable_reg && cmp_mismatch) || state_mismatch;

    // Let an exit that waits behind a checkpoint use that checkpoint
    assign exit_waiting = request_pending && (request_mode == `CPO_MODE_SPLIT);
    assign exit_from_ckpt = (phase_reg == `CPO_PH_CK_COMPARE) && ckpt_done && !exit_active_reg &&
        exit_waiting && !fault_now && !rollback_now;

    // Take the boot addresses as an exit or a clear starts
    assign clear_start = (phase_reg == `CPO_PH_FAULT) && fault_clear && !fault_now;

    // Start, complete or queue a mode request
    always @* begin
        queued_next = queued_reg;
        queued_mode_next = queued_mode_reg;
        start_entry = 1'b0;
        start_exit = 1'b0;
        if (exit_from_ckpt) begin
            queued_next = 1'b0;
            start_exit  = 1'b1;
        end else if (steady && request_pending) begin
            queued_next = 1'b0;
            if ((phase_reg == `CPO_PH_SPLIT) && (request_mode == `CPO_MODE_LOCK)) begin
                start_entry = 1'b1;
            end
            if ((phase_reg == `CPO_PH_LOCK) && (request_mode == `CPO_MODE_SPLIT)) begin
                start_exit = 1'b1;
            end
        end else if (request_take) begin
            queued_next = 1'b1;
            queued_mode_next = mode_req_mode;
        end
    end

    // Step the phases
    always @* begin
        phase_next = phase_reg;
        mode_next = mode_reg;
        exit_active_next = exit_active_reg || start_exit;
        gate_wait_next = gate_wait_reg && !gate_empty;
        drain_req_p_next = drain_req_p_reg;
        drain_req_c_next = drain_req_c_reg;
        flush_req_p_next = flush_req_p_reg;
        flush_req_c_next = flush_req_c_reg;
        lock_active_next = lock_active_reg;
        rep_record_next = rep_record_reg;
        chk_direct_next = chk_direct_reg;
        chk_cut_next = chk_cut_reg;
        freeze_next = freeze_reg;
        cmp_enable_next = cmp_enable_reg;
        gate_discard_next = gate_discard_reg;
        chk_ack_low_next = chk_ack_low_reg || !core_drain_ack[1];
        align_op_next = align_op_reg;
        align_request = 1'b0;
        align_cancel = 1'b0;
        ckpt_start_next = 1'b0;
        ckpt_restore_next = 1'b0;
        rb_start_next = 1'b0;
        ckpt_abort_next = 1'b0;
        rb_detail_next = rb_detail_reg;
        cfg_load_next = 1'b0;
        ev_ckpt_next = 1'b0;
        ev_rollback_next = 1'b0;
        ev_entry_next = 1'b0;
        ev_exit_next = 1'b0;
        fault_event_next = 1'b0;
        fault_cause_next = fault_cause_reg;
        fault_detail_next = fault_detail_reg;

        if (fault_now) begin
            // Enter fault and hold both cores drained. Lock stays up for this one cycle so
            // the gate sees the discard while it still owns an open epoch.
            phase_next = `CPO_PH_FAULT;
            lock_active_next = lock_active_reg && (phase_reg != `CPO_PH_FAULT);
            mode_next = `CPO_MODE_FAULT;
            exit_active_next = 1'b0;
            gate_wait_next = 1'b0;
            drain_req_p_next = 1'b1;
            drain_req_c_next = 1'b1;
            flush_req_p_next = flush_req_p_reg && !core_flush_ack[0];
            flush_req_c_next = flush_req_c_reg && !core_flush_ack[1];
            chk_direct_next = 1'b1;
            chk_cut_next = chk_cut_reg || lock_active_reg;
            gate_discard_next = gate_discard_reg || lock_active_reg;
            rep_record_next = 1'b0;
            cmp_enable_next = 1'b0;
            freeze_next = 1'b1;
            align_cancel = 1'b1;
            // Stop the checkpoint unit's compare or restore and cancel a pending commit
            ckpt_abort_next = 1'b1;
            fault_event_next = 1'b1;
            fault_cause_next = fault_cause_now;
            fault_detail_next = fault_detail_now;
        end else if (rollback_now) begin
            // Discard the epoch, count the retry and stop both cores
            phase_next = `CPO_PH_RB_FLUSH;
            cmp_enable_next = 1'b0;
            gate_discard_next = 1'b1;
            chk_cut_next = 1'b1;
            chk_direct_next = 1'b1;
            rep_record_next = 1'b0;
            drain_req_p_next = 1'b1;
            drain_req_c_next = 1'b1;
            freeze_next = 1'b1;
            rb_start_next = 1'b1;
            ev_rollback_next = 1'b1;
            rb_detail_next = state_mismatch ?
                {1'b1, {(DETAIL_W - 1 - `CPO_IMG_W) {1'b0}}, ckpt_fail_word} :
                {DETAIL_W{1'b0}};
        end else begin
            case (phase_reg)
                `CPO_PH_SPLIT: begin
                    if (start_entry) begin
                        // Load settings and drain both cores directly
                        phase_next = `CPO_PH_EN_DRAIN;
                        cfg_load_next = 1'b1;
                        gate_wait_next = 1'b0;
                        rep_record_next = 1'b0;
                        chk_direct_next = 1'b1;
                        freeze_next = 1'b1;
                        drain_req_p_next = 1'b1;
                        drain_req_c_next = 1'b1;
                    end
                end

                `CPO_PH_EN_DRAIN: begin
                    if (both_drained) begin
                        // Flush both and start recording the held inputs
                        phase_next = `CPO_PH_EN_FLUSH;
                        flush_req_p_next = 1'b1;
                        flush_req_c_next = 1'b1;
                        rep_record_next = 1'b1;
                    end
                end

                `CPO_PH_EN_FLUSH: begin
                    if (flush_req_p_reg && flush_req_c_reg && both_flushed) begin
                        phase_next = `CPO_PH_EN_COPY;
                        flush_req_p_next = 1'b0;
                        flush_req_c_next = 1'b0;
                        align_request = 1'b1;
                        align_op_next = ALIGN_ENTRY;
                    end
                end

                `CPO_PH_EN_COPY: begin
                    if (align_own_done) begin
                        // Release into lock, the checker following through the delay line
                        phase_next = `CPO_PH_EN_RELEASE;
                        mode_next = `CPO_MODE_LOCK;
                        lock_active_next = 1'b1;
                        cmp_enable_next = 1'b1;
                        chk_direct_next = 1'b0;
                        freeze_next = 1'b0;
                        drain_req_p_next = 1'b0;
                        drain_req_c_next = 1'b0;
                        chk_ack_low_next = 1'b0;
                        ev_entry_next = 1'b1;
                    end
                end

                `CPO_PH_EN_RELEASE, `CPO_PH_CK_RELEASE, `CPO_PH_RB_RELEASE: begin
                    phase_next = `CPO_PH_LOCK;
                end

                `CPO_PH_LOCK: begin
                    if (!log_replaying && (exit_active_next || ckpt_req)) begin
                        // Drain the primary and let the checker follow
                        phase_next = `CPO_PH_CK_DRAIN;
                        drain_req_p_next = 1'b1;
                        freeze_next = 1'b1;
                    end
                end

                `CPO_PH_CK_DRAIN: begin
                    // Wait for a checker ack raised by this drain, not the last release's
                    if (both_drained && chk_ack_low_reg) begin
                        phase_next = `CPO_PH_CK_COMPARE;
                        ckpt_start_next = 1'b1;
                    end
                end

                `CPO_PH_CK_COMPARE: begin
                    if (ckpt_done && (exit_active_reg || exit_from_ckpt)) begin
                        // Take the checker off the delay line and flush it
                        // The checker may still wait on a read that the primary's held device
                        // load made, so the responder answers it as in a rollback.
                        phase_next = `CPO_PH_EX_FLUSH;
                        ev_ckpt_next = 1'b1;
                        cmp_enable_next = 1'b0;
                        rep_record_next = 1'b0;
                        chk_direct_next = 1'b1;
                        chk_cut_next = 1'b1;
                        drain_req_c_next = 1'b1;
                        flush_req_c_next = 1'b1;
                    end else if (ckpt_done) begin
                        phase_next = `CPO_PH_CK_RELEASE;
                        ev_ckpt_next = 1'b1;
                        drain_req_p_next = 1'b0;
                        freeze_next = 1'b0;
                        chk_ack_low_next = 1'b0;
                    end
                end

                `CPO_PH_RB_FLUSH: begin
                    if (retry_check_reg) begin
                        // Flush both once the retry count is known to be within the limit
                        flush_req_p_next = 1'b1;
                        flush_req_c_next = 1'b1;
                        rep_record_next  = 1'b1;
                    end else if (flush_req_p_reg && flush_req_c_reg && both_flushed &&
                                 both_drained && !chk_outstanding) begin
                        phase_next = `CPO_PH_RB_RESTORE;
                        flush_req_p_next = 1'b0;
                        flush_req_c_next = 1'b0;
                        ckpt_restore_next = 1'b1;
                    end
                end

                `CPO_PH_RB_RESTORE: begin
                    if (ckpt_restore_done) begin
                        phase_next = `CPO_PH_RB_RELEASE;
                        cmp_enable_next = 1'b1;
                        gate_discard_next = 1'b0;
                        chk_cut_next = 1'b0;
                        chk_direct_next = 1'b0;
                        freeze_next = 1'b0;
                        drain_req_p_next = 1'b0;
                        drain_req_c_next = 1'b0;
                        chk_ack_low_next = 1'b0;
                    end
                end

                `CPO_PH_EX_FLUSH: begin
                    if (flush_req_c_reg && core_flush_ack[1] && !chk_outstanding) begin
                        phase_next = `CPO_PH_EX_WRITE;
                        flush_req_c_next = 1'b0;
                        align_request = 1'b1;
                        align_op_next = ALIGN_EXIT;
                    end
                end

                `CPO_PH_EX_WRITE: begin
                    if (align_own_done) begin
                        // Release both cores together into split
                        phase_next = `CPO_PH_EX_RELEASE;
                        mode_next = `CPO_MODE_SPLIT;
                        exit_active_next = 1'b0;
                        gate_wait_next = 1'b1;
                        lock_active_next = 1'b0;
                        chk_cut_next = 1'b0;
                        freeze_next = 1'b0;
                        drain_req_p_next = 1'b0;
                        drain_req_c_next = 1'b0;
                        ev_exit_next = 1'b1;
                    end
                end

                `CPO_PH_EX_RELEASE, `CPO_PH_FC_RELEASE: begin
                    phase_next = `CPO_PH_SPLIT;
                end

                `CPO_PH_FAULT: begin
                    lock_active_next = 1'b0;
                    flush_req_p_next = flush_req_p_reg && !core_flush_ack[0];
                    flush_req_c_next = flush_req_c_reg && !core_flush_ack[1];
                    if (fault_clear) begin
                        phase_next = `CPO_PH_FC_DRAIN;
                    end
                end

                `CPO_PH_FC_DRAIN: begin
                    flush_req_p_next = flush_req_p_reg && !core_flush_ack[0];
                    flush_req_c_next = flush_req_c_reg && !core_flush_ack[1];
                    // Wait for a stopped restore to finish its last word before the clear writes
                    if (both_drained && !restore_busy) begin
                        phase_next = `CPO_PH_FC_FLUSH;
                        flush_req_p_next = 1'b1;
                        flush_req_c_next = 1'b1;
                    end
                end

                `CPO_PH_FC_FLUSH: begin
                    if (flush_req_p_reg && flush_req_c_reg && both_flushed) begin
                        phase_next = `CPO_PH_FC_WRITE;
                        flush_req_p_next = 1'b0;
                        flush_req_c_next = 1'b0;
                        align_request = 1'b1;
                        align_op_next = ALIGN_CLEAR;
                    end
                end

                `CPO_PH_FC_WRITE: begin
                    if (align_own_done) begin
                        // Release both cores unskewed into split
                        phase_next = `CPO_PH_FC_RELEASE;
                        mode_next = `CPO_MODE_SPLIT;
                        gate_wait_next = 1'b1;
                        chk_cut_next = 1'b0;
                        gate_discard_next = 1'b0;
                        freeze_next = 1'b0;
                        drain_req_p_next = 1'b0;
                        drain_req_c_next = 1'b0;
                    end
                end

                default: begin
                    phase_next = phase_reg;
                end
            endcase
        end
    end

    // Decide offline requests
    // Both cores seen at once go to the even core, and a mode request taken in the same cycle
    // wins. The handshake needs no open delay, because it waits on nothing after reset.
    assign offline_busy = (offline_state_reg != OFFLINE_IDLE);
    assign offline_core_bit = offline_core_reg ? 2'b10 : 2'b01;
    assign offline_window = offline_busy ? offline_core_bit : 2'b00;
    assign offline_seen = offline_req & ~offline_ack_reg & ~offline_deny_reg & ~offline_window;
    assign offline_pair_ok = (phase_reg == `CPO_PH_SPLIT) && !queued_reg && !request_take &&
        !offline_busy;
    assign offline_accept = {offline_seen[1] && !offline_seen[0], offline_seen[0]} &
        {2{offline_pair_ok}};
    assign offline_refuse = offline_seen & ~offline_accept;
    assign offline_expired = |(offline_count_reg & offline_mask_reg);

    // Drain, flush and isolate the offline core
    always @* begin
        offline_state_next = offline_state_reg;
        offline_core_next = offline_core_reg;
        offline_count_next = offline_count_reg + 1'b1;
        offline_mask_next = offline_mask_reg;
        offline_flush_log_next = offline_flush_log_reg;
        offline_ack_next = offline_ack_reg;
        offline_timeout = 2'b00;
        case (offline_state_reg)
            OFFLINE_IDLE: begin
                offline_count_next = {TMO_COUNT_W{1'b0}};
                if (|offline_accept) begin
                    // Take the written timeouts, because a split pair has no entry to load them
                    offline_state_next = OFFLINE_DRAIN;
                    offline_core_next = offline_accept[1];
                    offline_mask_next = {{(TMO_COUNT_W - 1) {1'b0}}, 1'b1} <<
                        cfg_tmo_written[0+:`CPO_TMO_LOG_W];
                    offline_flush_log_next = cfg_tmo_written[`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
                end
            end

            OFFLINE_DRAIN: begin
                if (core_drain_ack[offline_core_reg]) begin
                    offline_state_next = OFFLINE_FLUSH;
                    offline_count_next = {TMO_COUNT_W{1'b0}};
                    offline_mask_next = {{(TMO_COUNT_W - 1) {1'b0}}, 1'b1} << offline_flush_log_reg;
                end else if (offline_expired) begin
                    offline_state_next = OFFLINE_IDLE;
                    offline_timeout = offline_core_bit;
                end
            end

            OFFLINE_FLUSH: begin
                if (core_flush_ack[offline_core_reg]) begin
                    offline_state_next = OFFLINE_HOLD;
                    offline_ack_next   = offline_ack_reg | offline_core_bit;
                end else if (offline_expired) begin
                    offline_state_next = OFFLINE_IDLE;
                    offline_timeout = offline_core_bit;
                end
            end

            OFFLINE_HOLD: begin
                offline_count_next = offline_count_reg;
                if (!offline_req[offline_core_reg]) begin
                    offline_state_next = OFFLINE_RELEASE;
                end
            end

            default: begin
                offline_state_next = OFFLINE_IDLE;
                offline_ack_next   = offline_ack_reg & ~offline_core_bit;
            end
        endcase
    end

    // Hold a deny until its request falls
    assign offline_deny_next = (offline_deny_reg & offline_req) | offline_refuse | offline_timeout;

    // Add the offline core's drain and flush to the pair's own
    assign offline_drain_next = ((offline_state_next == OFFLINE_DRAIN) ||
        (offline_state_next == OFFLINE_FLUSH) || (offline_state_next == OFFLINE_HOLD)) ?
        (offline_core_next ? 2'b10 : 2'b01) : 2'b00;
    assign offline_flush_next = ((offline_state_next == OFFLINE_FLUSH) ||
        (offline_state_next == OFFLINE_HOLD)) ? (offline_core_next ? 2'b10 : 2'b01) : 2'b00;

    // Start the transfer unit once its previous operation has ended
    always @* begin
        align_start_next   = 1'b0;
        align_pending_next = 1'b0;
        if (!align_cancel && (align_request || align_pending_reg)) begin
            if (!align_busy_reg || align_done) begin
                align_start_next = 1'b1;
            end else begin
                align_pending_next = 1'b1;
            end
        end
        align_busy_next = (align_busy_reg && !align_done) || align_start_next;
    end

    // Restart the timer at every phase change
    always @* begin
        if ((phase_next != phase_reg) || !timer_run) begin
            tmo_count_next = {TMO_COUNT_W{1'b0}};
        end else begin
            tmo_count_next = tmo_count_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= `CPO_PH_SPLIT;
            mode_reg <= `CPO_MODE_SPLIT;
            queued_reg <= 1'b0;
            queued_mode_reg <= `CPO_MODE_SPLIT;
            exit_active_reg <= 1'b0;
            gate_wait_reg <= 1'b0;
            drain_req_p_reg <= 1'b0;
            drain_req_c_reg <= 1'b0;
            flush_req_p_reg <= 1'b0;
            flush_req_c_reg <= 1'b0;
            lock_active_reg <= 1'b0;
            rep_record_reg <= 1'b0;
            chk_direct_reg <= 1'b1;
            chk_cut_reg <= 1'b0;
            freeze_reg <= 1'b0;
            irq_freeze_reg <= 1'b0;
            cmp_enable_reg <= 1'b0;
            gate_discard_reg <= 1'b0;
            chk_ack_low_reg <= 1'b0;
            align_start_reg <= 1'b0;
            align_op_reg <= ALIGN_ENTRY;
            align_busy_reg <= 1'b0;
            align_pending_reg <= 1'b0;
            ckpt_start_reg <= 1'b0;
            ckpt_restore_reg <= 1'b0;
            rb_start_reg <= 1'b0;
            ckpt_abort_reg <= 1'b0;
            boot_take_reg <= 1'b0;
            retry_check_reg <= 1'b0;
            rb_detail_reg <= {DETAIL_W{1'b0}};
            cfg_load_reg <= 1'b0;
            ev_ckpt_reg <= 1'b0;
            ev_rollback_reg <= 1'b0;
            ev_entry_reg <= 1'b0;
            ev_exit_reg <= 1'b0;
            fault_event_reg <= 1'b0;
            fault_cause_reg <= `CPO_CAUSE_NONE;
            fault_detail_reg <= {DETAIL_W{1'b0}};
            tmo_count_reg <= {TMO_COUNT_W{1'b0}};
            tmo_mask_reg <= {TMO_COUNT_W{1'b0}};
            offline_state_reg <= OFFLINE_IDLE;
            offline_core_reg <= 1'b0;
            offline_count_reg <= {TMO_COUNT_W{1'b0}};
            offline_mask_reg <= {TMO_COUNT_W{1'b0}};
            offline_flush_log_reg <= `CPO_TMO_LOG_MIN;
            offline_ack_reg <= 2'b00;
            offline_deny_reg <= 2'b00;
            ev_offline_deny_reg <= 2'b00;
            drain_out_reg <= 2'b00;
            flush_out_reg <= 2'b00;
        end else begin
            phase_reg <= phase_next;
            mode_reg <= mode_next;
            queued_reg <= queued_next && !fault_now;
            queued_mode_reg <= queued_mode_next;
            exit_active_reg <= exit_active_next;
            gate_wait_reg <= gate_wait_next;
            drain_req_p_reg <= drain_req_p_next;
            drain_req_c_reg <= drain_req_c_next;
            flush_req_p_reg <= flush_req_p_next;
            flush_req_c_reg <= flush_req_c_next;
            lock_active_reg <= lock_active_next;
            rep_record_reg <= rep_record_next;
            chk_direct_reg <= chk_direct_next;
            chk_cut_reg <= chk_cut_next;
            freeze_reg <= freeze_next;
            irq_freeze_reg <= freeze_next || (lock_active_next && log_replaying);
            cmp_enable_reg <= cmp_enable_next;
            gate_discard_reg <= gate_discard_next;
            chk_ack_low_reg <= chk_ack_low_next;
            align_start_reg <= align_start_next;
            align_op_reg <= align_op_next;
            align_busy_reg <= align_busy_next;
            align_pending_reg <= align_pending_next;
            ckpt_start_reg <= ckpt_start_next;
            ckpt_restore_reg <= ckpt_restore_next;
            rb_start_reg <= rb_start_next;
            ckpt_abort_reg <= ckpt_abort_next;
            boot_take_reg <= start_exit || clear_start;
            retry_check_reg <= rb_start_reg;
            rb_detail_reg <= rb_detail_next;
            cfg_load_reg <= cfg_load_next;
            ev_ckpt_reg <= ev_ckpt_next;
            ev_rollback_reg <= ev_rollback_next;
            ev_entry_reg <= ev_entry_next;
            ev_exit_reg <= ev_exit_next;
            fault_event_reg <= fault_event_next;
            fault_cause_reg <= fault_cause_next;
            fault_detail_reg <= fault_detail_next;
            tmo_count_reg <= tmo_count_next;
            tmo_mask_reg <= {{(TMO_COUNT_W - 1) {1'b0}}, 1'b1} << tmo_log;
            offline_state_reg <= offline_state_next;
            offline_core_reg <= offline_core_next;
            offline_count_reg <= offline_count_next;
            offline_mask_reg <= offline_mask_next;
            offline_flush_log_reg <= offline_flush_log_next;
            offline_ack_reg <= offline_ack_next;
            offline_deny_reg <= offline_deny_next;
            ev_offline_deny_reg <= offline_deny_next & ~offline_deny_reg;
            drain_out_reg <= {drain_req_c_next, drain_req_p_next} | offline_drain_next;
            flush_out_reg <= {flush_req_c_next, flush_req_p_next} | offline_flush_next;
        end
    end

    assign drain_req_p = drain_out_reg[0];
    assign drain_req_c = drain_out_reg[1];
    assign flush_req_p = flush_out_reg[0];
    assign flush_req_c = flush_out_reg[1];
    assign lock_active = lock_active_reg;
    assign rep_record = rep_record_reg;
    assign chk_direct = chk_direct_reg;
    assign chk_cut = chk_cut_reg;
    assign irq_freeze = irq_freeze_reg;
    assign cmp_enable = cmp_enable_reg;
    assign gate_discard = gate_discard_reg;
    assign align_start = align_start_reg;
    assign align_op = align_op_reg;
    assign ckpt_start = ckpt_start_reg;
    assign ckpt_restore = ckpt_restore_reg;
    assign rb_start = rb_start_reg;
    assign ckpt_abort = ckpt_abort_reg;
    assign boot_take = boot_take_reg;
    assign cfg_load = cfg_load_reg;
    assign st_mode = mode_reg;
    assign st_phase = phase_reg;
    assign st_queued = queued_reg;
    assign st_queued_mode = queued_mode_reg;
    assign ev_ckpt = ev_ckpt_reg;
    assign ev_rollback = ev_rollback_reg;
    assign ev_entry = ev_entry_reg;
    assign ev_exit = ev_exit_reg;
    assign fault_event = fault_event_reg;
    assign fault_cause = fault_cause_reg;
    assign fault_detail = fault_detail_reg;
    assign offline_ack = offline_ack_reg;
    assign offline_deny = offline_deny_reg;
    assign offline_isolate = (offline_state_reg == OFFLINE_HOLD) ? offline_core_bit : 2'b00;
    assign st_offline = offline_window;
    assign ev_offline_deny = ev_offline_deny_reg;

endmodule
