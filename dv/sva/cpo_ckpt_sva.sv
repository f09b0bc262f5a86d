// Checkpoint checks

`include "cpo_defs.vh"

module cpo_ckpt_sva (
    input logic clk,
    input logic rst_n,
    input logic lock_active,
    input logic [`CPO_RETRY_W-1:0] cfg_retry_limit,
    input logic log_replaying,
    input logic ckpt_req,
    input logic ckpt_start,
    input logic ckpt_done,
    input logic ckpt_match,
    input logic epoch_commit,
    input logic ckpt_restore,
    input logic ckpt_restore_done,
    input logic rb_start,
    input logic ckpt_abort,
    input logic retry_exceeded,
    input logic restore_busy,
    input logic img_we,
    input logic compare_write,
    input logic ram_read,
    input logic active_reg,
    input logic [1:0] state_reg,
    input logic [1:0] ck_st_valid,
    input logic [1:0] ck_st_ready,
    input logic [1:0] ck_st_write,
    input logic [2*`CPO_ST_ADDR_W-1:0] ck_st_addr,
    input logic [2*`CPO_ST_DATA_W-1:0] ck_st_wdata,
    input logic [1:0] buf_in_valid,
    input logic [1:0] buf_in_ready
);

    localparam logic [1:0] STATE_IDLE = 2'd0;
    localparam logic [1:0] STATE_RESTORE = 2'd3;

    // A latched restore starts once the reads of an abandoned compare have drained
    localparam int RESTORE_WAIT = 64;

    // A fault leaves at most 4 cycles of read latency and 8 buffered words to drop
    localparam int FAULT_SETTLE = 16;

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

    logic compare_open;
    logic restore_open;
    logic restore_stopped;
    logic match_seen;
    logic active_seen;
    logic [`CPO_RETRY_W:0] retries;

    // Track open transfers
    always @(posedge clk) begin
        if (!rst_n) begin
            compare_open <= 1'b0;
            restore_open <= 1'b0;
        end else begin
            if (ckpt_start) begin
                compare_open <= 1'b1;
            end else if (ckpt_done || rb_start || ckpt_abort) begin
                compare_open <= 1'b0;
            end
            if (ckpt_restore) begin
                restore_open <= 1'b1;
            end else if (ckpt_restore_done || (restore_stopped && !restore_busy)) begin
                restore_open <= 1'b0;
            end
        end
    end

    // Note a fault until the next restore or compare
    always @(posedge clk) begin
        if (!rst_n || ckpt_restore || ckpt_start) begin
            restore_stopped <= 1'b0;
        end else if (ckpt_abort) begin
            restore_stopped <= 1'b1;
        end
    end

    // Remember the last cycle's match and image half
    always @(posedge clk) begin
        if (!rst_n) begin
            match_seen  <= 1'b0;
            active_seen <= 1'b0;
        end else begin
            match_seen  <= ckpt_done && ckpt_match && !rb_start && !ckpt_abort;
            active_seen <= active_reg;
        end
    end

    // Count rollbacks since the last commit
    always @(posedge clk) begin
        if (!rst_n || !lock_active || epoch_commit) begin
            retries <= '0;
        end else if (rb_start && (retries != 4'd8)) begin
            retries <= retries + 1'b1;
        end
    end

    // Check the start and end handshakes
    a_start_idle :
    assert property (ckpt_start |-> (state_reg == STATE_IDLE) && !compare_open && !restore_open);

    a_fault_settles :
    assert property (
        ckpt_abort && (state_reg != STATE_IDLE) && (state_reg != STATE_RESTORE) |->
        ##[1:FAULT_SETTLE] (state_reg == STATE_IDLE) || ((ck_st_valid & ~ck_st_ready) != 2'b00));

    a_restore_single :
    assert property (ckpt_restore |-> !compare_open && !restore_open);

    a_restore_runs :
    assert property (ckpt_restore |-> ##[0:RESTORE_WAIT] ((state_reg == STATE_RESTORE) ||
        !lock_active));

    a_done_once :
    assert property (ckpt_done |-> compare_open);

    a_restore_done_once :
    assert property (ckpt_restore_done |-> restore_open);

    a_pulses :
    assert property ((ckpt_done |=> !ckpt_done) and(ckpt_restore_done |=> !ckpt_restore_done));

    // Check a fault stops the restore after the word already presented
    a_stop_no_read :
    assert property (ckpt_abort || restore_stopped |-> !ram_read);

    a_stop_holds_word :
    assert property (disable iff ($sampled(reset_recent)) 
        restore_stopped && ((ck_st_valid & ck_st_write) != 2'b00) |->
        $past((ck_st_valid & ck_st_write) != 2'b00) && $stable(ck_st_addr));

    a_stop_ends :
    assert property (
        ckpt_abort && (state_reg == STATE_RESTORE) |-> ##[1:RESTORE_WAIT] (state_reg == STATE_IDLE));

    a_stop_not_restarted :
    assert property (disable iff ($sampled(reset_recent)) restore_stopped && !restore_busy |=> !restore_busy || $past(ckpt_restore));

    a_busy_flag :
    assert property (restore_busy == (state_reg == STATE_RESTORE));

    // Check the commit follows an accepted match by one cycle
    a_commit_after_match :
    assert property (epoch_commit |-> match_seen);

    a_commit_taken :
    assert property (match_seen && !rb_start && !ckpt_abort |-> epoch_commit);

    a_no_commit_in_rollback :
    assert property (rb_start |-> !epoch_commit);

    a_no_commit_in_abort :
    assert property (ckpt_abort |-> !epoch_commit);

    a_abort_not_rollback :
    assert property (ckpt_abort |-> !rb_start);

    a_flip_on_commit :
    assert property (disable iff ($sampled(reset_recent)) (active_reg != active_seen) && !$past(img_we) |-> $past(epoch_commit));

    a_commit_flips :
    assert property (epoch_commit && !img_we |=> active_reg != active_seen);

    // Check the request rules
    a_req_in_lock :
    assert property (ckpt_req |-> lock_active);

    a_req_not_replaying :
    assert property (ckpt_req |-> !log_replaying);

    a_req_until_start :
    assert property (ckpt_req && !ckpt_start && !rb_start && lock_active |=>
        ckpt_req || log_replaying || !lock_active);

    // Check the retry limit against an independent count
    a_retry_limit :
    assert property (disable iff ($sampled(reset_recent)) $past(
        rb_start
    ) |-> retry_exceeded == (retries > {1'b0, $past(
        cfg_retry_limit
    )}));

    // Check the single image port is never asked twice
    a_port_single :
    assert property ($onehot0({img_we, compare_write, ram_read}));

    // Check the state-port handshake
    a_state_hold :
    assert property (disable iff ($sampled(reset_recent)) (ck_st_valid[0] && !ck_st_ready[0]) |=> ck_st_valid[0] && $stable(
        ck_st_addr[0+:`CPO_ST_ADDR_W]
    ) && $stable(
        ck_st_write[0]
    ));

    a_state_hold_checker :
    assert property (disable iff ($sampled(reset_recent)) (ck_st_valid[1] && !ck_st_ready[1]) |=> ck_st_valid[1] && $stable(
        ck_st_addr[`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W]
    ) && $stable(
        ck_st_write[1]
    ));

    a_state_wdata_hold :
    assert property (disable iff ($sampled(reset_recent)) ((ck_st_valid & ~ck_st_ready & ck_st_write) != 2'b00) |=> $stable(
        ck_st_wdata
    ));

    a_response_room :
    assert property ((buf_in_valid & ~buf_in_ready) == 2'b00);

    a_outputs_known :
    assert property (!$isunknown(
        {
            ckpt_req,
            ckpt_done,
            ckpt_match,
            epoch_commit,
            ckpt_restore_done,
            retry_exceeded,
            ck_st_valid
        }
    ));

    c_commit :
    cover property (epoch_commit);

    c_fail :
    cover property (ckpt_done && !ckpt_match);

    c_retry_exceeded :
    cover property (retry_exceeded);

    c_compare_abort :
    cover property (rb_start && compare_open);

    c_commit_cancel :
    cover property (match_seen && rb_start);

    c_compare_fault :
    cover property (ckpt_abort && compare_open);

    c_restore_stopped :
    cover property (ckpt_abort && (state_reg == STATE_RESTORE));
    c_restore_stopped_held :
    cover property (restore_stopped && ((ck_st_valid & ~ck_st_ready) != 2'b00));
    c_restore_latched :
    cover property (ckpt_restore && (state_reg != STATE_IDLE));

endmodule

bind cpo_ckpt cpo_ckpt_sva u_ckpt_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lock_active(lock_active),
    .cfg_retry_limit(cfg_retry_limit),
    .log_replaying(log_replaying),
    .ckpt_req(ckpt_req),
    .ckpt_start(ckpt_start),
    .ckpt_done(ckpt_done),
    .ckpt_match(ckpt_match),
    .epoch_commit(epoch_commit),
    .ckpt_restore(ckpt_restore),
    .ckpt_restore_done(ckpt_restore_done),
    .rb_start(rb_start),
    .ckpt_abort(ckpt_abort),
    .retry_exceeded(retry_exceeded),
    .restore_busy(restore_busy),
    .img_we(img_we),
    .compare_write(compare_write),
    .ram_read(ram_read),
    .active_reg(active_reg),
    .state_reg(state_reg),
    .ck_st_valid(ck_st_valid),
    .ck_st_ready(ck_st_ready),
    .ck_st_write(ck_st_write),
    .ck_st_addr(ck_st_addr),
    .ck_st_wdata(ck_st_wdata),
    .buf_in_valid(buf_in_valid),
    .buf_in_ready(buf_in_ready)
);
