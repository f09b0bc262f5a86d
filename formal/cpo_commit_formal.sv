// Epoch commit proof

`include "cpo_defs.vh"

module cpo_commit_formal #(
    parameter int IMG_WORDS = 4,
    parameter int WORDS_MIN = 1,
    parameter int WORDS_MAX = IMG_WORDS,
    parameter int SKEW_MAX = 3,
    parameter int ROLLBACK_EXTRA = 6,
    parameter int CLEAR_MIN = 6,
    parameter bit CHECK_COMMIT = 1'b1,
    parameter bit CHECK_WORDS = 1'b1,
    parameter bit CHECK_RULES = 1'b1,
    parameter bit COVER = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Register file
    input logic mode_req_valid,
    input logic [`CPO_MODE_W-1:0] mode_req_mode,
    input logic fault_clear,
    input logic [`CPO_IMG_W-1:0] cfg_img_words,
    input logic [`CPO_RETRY_W-1:0] cfg_retry_limit,
    input logic [`CPO_INTERVAL_W-1:0] cfg_interval,
    input logic [`CPO_TMO_LOG_W-1:0] cfg_idle_log,

    // Cores
    input logic [1:0] core_drain_ack,
    input logic [1:0] core_flush_ack,
    input logic [1:0] skew,
    input logic [1:0] core_st_ready,
    input logic [2*`CPO_ST_DATA_W-1:0] core_st_rdata,
    input logic [2:0] st_latency_p,
    input logic [2:0] st_latency_c,
    input logic [`CPO_RET_SLOTS-1:0] pri_ret_valid,

    // Other units
    input logic chk_outstanding,
    input logic cmp_mismatch,
    input logic cmp_selftest_fail,
    input logic align_done,
    input logic align_fail,
    input logic [`CPO_IMG_W-1:0] align_fail_word,
    input logic img_we,
    input logic [`CPO_IMG_W-1:0] img_addr,
    input logic [`CPO_ST_DATA_W-1:0] img_wdata,
    input logic gate_empty,
    input logic gate_write_error,
    input logic gate_ckpt_req,
    input logic gate_open_busy,
    input logic log_ckpt_req,
    input logic log_fault,
    input logic [`CPO_CAUSE_W-1:0] log_fault_cause,
    input logic log_replaying,

    // Watched image word
    input logic [`CPO_IMG_W-1:0] watch_word
);

    localparam int DW = `CPO_ST_DATA_W;
    localparam int SW = `CPO_ST_ADDR_W;
    localparam int LATENCY_MAX = `CPO_ST_MAX_LATENCY;
    localparam int AGE_W = 8;
    localparam logic [AGE_W-1:0] AGE_SAT = '1;
    localparam logic [`CPO_TMO_LOG_W-1:0] TMO_LOG = `CPO_TMO_LOG_MIN;

    // Sequencer outputs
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
    wire ckpt_abort;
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

    // Checkpoint unit outputs
    wire ckpt_req;
    wire ckpt_done;
    wire ckpt_match;
    wire [`CPO_IMG_W-1:0] ckpt_fail_word;
    wire epoch_commit;
    wire ckpt_restore_done;
    wire retry_exceeded;
    wire restore_busy;
    wire [1:0] ck_st_valid;
    wire [1:0] ck_st_write;
    wire [2*SW-1:0] ck_st_addr;
    wire [2*DW-1:0] ck_st_wdata;
    logic [1:0] ck_st_rvalid;

    cpo_seq u_seq (
        .clk(clk),
        .rst_n(rst_n),
        .mode_req_valid(mode_req_valid),
        .mode_req_mode(mode_req_mode),
        .mode_req_ready(mode_req_ready),
        .fault_clear(fault_clear),
        .clear_ready(clear_ready),
        .cfg_tmo_log({4{TMO_LOG}}),
        .cfg_load(cfg_load),
        .core_drain_ack(core_drain_ack),
        .core_flush_ack(core_flush_ack),
        .drain_req_p(drain_req_p),
        .drain_req_c(drain_req_c),
        .flush_req_p(flush_req_p),
        .flush_req_c(flush_req_c),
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
        .ckpt_abort(ckpt_abort),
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
        .ev_ckpt(ev_ckpt),
        .ev_rollback(ev_rollback),
        .ev_entry(ev_entry),
        .ev_exit(ev_exit),
        .fault_event(fault_event),
        .fault_cause(fault_cause),
        .fault_detail(fault_detail)
    );

    cpo_ckpt #(
        .IMG_WORDS(IMG_WORDS)
    ) u_ckpt (
        .clk(clk),
        .rst_n(rst_n),
        .lock_active(lock_active),
        .pri_ret_valid(pri_ret_valid),
        .cfg_interval(cfg_interval),
        .cfg_idle_log(cfg_idle_log),
        .cfg_img_words(cfg_img_words),
        .cfg_retry_limit(cfg_retry_limit),
        .gate_ckpt_req(gate_ckpt_req),
        .gate_open_busy(gate_open_busy),
        .log_ckpt_req(log_ckpt_req),
        .log_replaying(log_replaying),
        .ckpt_req(ckpt_req),
        .ckpt_start(ckpt_start),
        .ckpt_done(ckpt_done),
        .ckpt_match(ckpt_match),
        .ckpt_fail_word(ckpt_fail_word),
        .epoch_commit(epoch_commit),
        .ckpt_restore(ckpt_restore),
        .ckpt_restore_done(ckpt_restore_done),
        .rb_start(rb_start),
        .ckpt_abort(ckpt_abort),
        .retry_exceeded(retry_exceeded),
        .restore_busy(restore_busy),
        .img_we(img_we),
        .img_addr(img_addr),
        .img_wdata(img_wdata),
        .ck_st_valid(ck_st_valid),
        .ck_st_ready(core_st_ready),
        .ck_st_write(ck_st_write),
        .ck_st_addr(ck_st_addr),
        .ck_st_wdata(ck_st_wdata),
        .ck_st_rvalid(ck_st_rvalid),
        .ck_st_rdata(core_st_rdata)
    );

    // Reset in the first cycle, and again at any time
    logic started = 1'b0;

    always @(posedge clk) started <= 1'b1;

    always @(*) begin
        if (!started) assume (!rst_n);
    end

    // Settings hold still between entries
    logic [`CPO_IMG_W-1:0] img_words_q;
    logic [`CPO_RETRY_W-1:0] retry_limit_q;
    logic [`CPO_INTERVAL_W-1:0] interval_q;
    logic [`CPO_TMO_LOG_W-1:0] idle_log_q;
    logic [`CPO_IMG_W-1:0] watch_word_q;
    logic [2:0] latency_p_q;
    logic [2:0] latency_c_q;
    logic [1:0] skew_q;

    always @(posedge clk) begin
        img_words_q <= cfg_img_words;
        retry_limit_q <= cfg_retry_limit;
        interval_q <= cfg_interval;
        idle_log_q <= cfg_idle_log;
        watch_word_q <= watch_word;
        latency_p_q <= st_latency_p;
        latency_c_q <= st_latency_c;
        skew_q <= skew;
    end

    always @(*) begin
        assume (cfg_img_words >= WORDS_MIN && cfg_img_words <= WORDS_MAX);
        assume (cfg_interval >= `CPO_INTERVAL_MIN && cfg_interval <= `CPO_INTERVAL_MAX);
        assume (cfg_idle_log >= `CPO_IDLE_LOG_MIN && cfg_idle_log <= `CPO_IDLE_LOG_MAX);
        assume (watch_word < IMG_WORDS);
        assume (st_latency_p >= 1 && st_latency_p <= LATENCY_MAX);
        assume (st_latency_c >= 1 && st_latency_c <= LATENCY_MAX);
        assume (skew >= 1 && skew <= SKEW_MAX);
        if (started) begin
            assume (cfg_img_words == img_words_q);
            assume (cfg_retry_limit == retry_limit_q);
            assume (cfg_interval == interval_q);
            assume (cfg_idle_log == idle_log_q);
            assume (watch_word == watch_word_q);
            assume (st_latency_p == latency_p_q);
            assume (st_latency_c == latency_c_q);
            assume (skew == skew_q);
        end
    end

    // Register file rules
    always @(*) begin
        if (mode_req_valid) assume (mode_req_mode == `CPO_MODE_SPLIT || mode_req_mode == `CPO_MODE_LOCK);
        if (fault_clear) assume (clear_ready);
    end

    // Requests each core sees
    // In lock the checker takes the primary's drain and flush through the delay line.
    logic [SKEW_MAX-1:0] drain_line;
    logic [SKEW_MAX-1:0] flush_line;

    always @(posedge clk) begin
        drain_line <= {drain_line[SKEW_MAX-2:0], drain_req_p};
        flush_line <= {flush_line[SKEW_MAX-2:0], flush_req_p};
    end

    wire line_control = lock_active && !chk_direct;
    wire line_drain = drain_line[skew-1];
    wire line_flush = flush_line[skew-1];
    wire [1:0] drain_seen = {line_control ? line_drain : drain_req_c, drain_req_p};
    wire [1:0] flush_seen = {line_control ? line_flush : flush_req_c, flush_req_p};
    logic [1:0] drain_seen_q;
    logic [1:0] flush_seen_q;

    always @(posedge clk) begin
        drain_seen_q <= rst_n ? drain_seen : 2'b00;
        flush_seen_q <= rst_n ? flush_seen : 2'b00;
    end

    // Acks answer a request and fall the cycle after it does, and a drained core takes
    // state port requests
    always @(*) begin
        for (int core = 0; core < 2; core++) begin
            if (core_drain_ack[core]) assume (drain_seen_q[core]);
            if (core_flush_ack[core]) assume (flush_seen_q[core]);
            if (core_drain_ack[core]) assume (core_st_ready[core]);
        end
    end

    // State port: reads answered in order after a fixed latency
    typedef struct packed {
        logic valid;
        logic current;
        logic [SW-1:0] addr;
    } st_slot_t;

    st_slot_t pipe_p[0:LATENCY_MAX-1];
    st_slot_t pipe_c[0:LATENCY_MAX-1];
    wire [1:0] st_read = ck_st_valid & core_st_ready & ~ck_st_write;
    st_slot_t out_p;
    st_slot_t out_c;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int i = 0; i < LATENCY_MAX; i++) begin
                pipe_p[i] <= '0;
                pipe_c[i] <= '0;
            end
        end else begin
            pipe_p[0] <= '{valid: st_read[0], current: !ckpt_start, addr: ck_st_addr[0*SW+:SW]};
            pipe_c[0] <= '{valid: st_read[1], current: !ckpt_start, addr: ck_st_addr[1*SW+:SW]};
            for (int i = 1; i < LATENCY_MAX; i++) begin
                pipe_p[i] <= pipe_p[i-1];
                pipe_c[i] <= pipe_c[i-1];
            end
            if (ckpt_start) begin
                for (int i = 1; i < LATENCY_MAX; i++) begin
                    pipe_p[i].current <= 1'b0;
                    pipe_c[i].current <= 1'b0;
                end
            end
        end
    end

    always @(*) begin
        out_p = pipe_p[st_latency_p-1];
        out_c = pipe_c[st_latency_c-1];
        ck_st_rvalid = {out_c.valid, out_p.valid};
    end

    // Transfer unit handshake
    logic align_busy;

    always @(posedge clk) begin
        if (!rst_n) align_busy <= 1'b0;
        else if (align_start) align_busy <= 1'b1;
        else if (align_done) align_busy <= 1'b0;
    end

    always @(*) begin
        if (align_done) assume (align_busy);
        if (align_fail) assume (align_done);
        if (img_we) assume (align_busy && (align_op == 2'd0));
    end

    // Words and events of the current checkpoint
    logic open;
    logic committed;
    logic got_p;
    logic got_c;
    logic [DW-1:0] value_p;
    logic [DW-1:0] value_c;
    logic [`CPO_IMG_W-1:0] words;
    logic mismatch_seen;
    logic cancel_seen;
    logic fault_seen;

    wire watch_p = out_p.valid && out_p.current && (out_p.addr == watch_word);
    wire watch_c = out_c.valid && out_c.current && (out_c.addr == watch_word);

    always @(posedge clk) begin
        if (!rst_n) begin
            open <= 1'b0;
            committed <= 1'b0;
            got_p <= 1'b0;
            got_c <= 1'b0;
            words <= '0;
            mismatch_seen <= 1'b0;
            cancel_seen <= 1'b0;
            fault_seen <= 1'b0;
        end else if (ckpt_start) begin
            open <= 1'b1;
            committed <= 1'b0;
            got_p <= 1'b0;
            got_c <= 1'b0;
            words <= cfg_img_words;
            mismatch_seen <= cmp_mismatch;
            cancel_seen <= rb_start || ckpt_abort;
            fault_seen <= fault_event;
        end else begin
            if (epoch_commit) committed <= 1'b1;
            if (watch_p && !got_p) begin
                got_p <= 1'b1;
                value_p <= core_st_rdata[0*DW+:DW];
            end
            if (watch_c && !got_c) begin
                got_c <= 1'b1;
                value_c <= core_st_rdata[1*DW+:DW];
            end
            if (cmp_mismatch) mismatch_seen <= 1'b1;
            if (rb_start || ckpt_abort) cancel_seen <= 1'b1;
            if (fault_event) fault_seen <= 1'b1;
        end
    end

    wire live = started && rst_n;

    // A commit follows matching states
    always @(*) begin
        if (CHECK_WORDS && live && epoch_commit && (watch_word < words))
            assert (got_p && got_c && (value_p == value_c));
        if (CHECK_COMMIT && live && epoch_commit) begin
            assert (open && !committed);
            assert (!mismatch_seen);
            assert (!cancel_seen && !rb_start && !ckpt_abort);
            assert (!fault_seen && !fault_event);
        end
    end

    // Cores held drained, and flushed, since their acks
    logic [1:0] drained;
    logic [1:0] flushed;
    logic commit_quiet;

    always @(posedge clk) begin
        if (!rst_n) begin
            drained <= 2'b00;
            flushed <= 2'b00;
            commit_quiet <= 1'b0;
        end else begin
            for (int core = 0; core < 2; core++) begin
                drained[core] <= drain_seen[core] && (drained[core] || core_drain_ack[core]);
                flushed[core] <= drain_seen[core] &&
                    (flushed[core] || ((drained[core] || core_drain_ack[core]) && flush_seen[core] &&
                     core_flush_ack[core]));
            end
            commit_quiet <= drain_req_p && (commit_quiet || (epoch_commit && drained[0]));
        end
    end

    // Age of the discard state and how it began
    logic lock_q = 1'b0;
    logic discard_q = 1'b0;
    logic discard_by_fault;
    logic [AGE_W-1:0] discard_age;

    always @(posedge clk) begin
        lock_q <= rst_n && lock_active;
        discard_q <= rst_n && gate_discard;
        if (!rst_n || !gate_discard) begin
            discard_age <= '0;
            discard_by_fault <= 1'b0;
        end else begin
            if (discard_age != AGE_SAT) discard_age <= discard_age + 1'b1;
            if (st_phase == `CPO_PH_FAULT) discard_by_fault <= 1'b1;
        end
    end

    wire [AGE_W-1:0] rollback_min = cfg_img_words[AGE_W-1:0] + ROLLBACK_EXTRA[AGE_W-1:0];

    // Rules the gate's proofs take as given
    logic rst_q = 1'b1;
    logic rst_qq = 1'b1;

    always @(posedge clk) begin
        rst_q <= rst_n;
        rst_qq <= rst_q;
    end

    always @(*) begin
        if (CHECK_RULES && started && (!rst_q || !rst_qq))
            assert (!lock_active && !gate_discard && !epoch_commit && !cfg_load);
        if (CHECK_RULES && live) begin
            if (epoch_commit) assert (lock_active && !gate_discard && drained[0]);
            if (lock_active && !lock_q) assert (!gate_discard && (&flushed));
            if (!lock_active && lock_q) assert (gate_discard || commit_quiet);
            if (gate_discard && !discard_q) assert (lock_active);
            if (!gate_discard && discard_q) begin
                assert (&flushed);
                if (discard_by_fault) assert (discard_age >= CLEAR_MIN - 1);
                if (!discard_by_fault) assert (discard_age >= rollback_min - 1);
            end
            if (cfg_load) assert (!lock_active);
        end
    end

    logic committed_before;

    always @(posedge clk) begin
        if (!rst_n) committed_before <= 1'b0;
        else if (epoch_commit) committed_before <= 1'b1;
    end

    // Scenarios a run must reach
    always @(*) begin
        if (COVER && live) begin
            cover (epoch_commit);
            cover (epoch_commit && (words == IMG_WORDS));
            cover (epoch_commit && committed_before);
            cover (!gate_discard && discard_q && !discard_by_fault);
            cover (!gate_discard && discard_q && discard_by_fault);
            cover (!lock_active && lock_q && !gate_discard);
        end
    end

endmodule
