// BIST sequencer checks

`include "cpo_bist_defs.vh"

module cpo_bist_seq_sva (
    input logic clk,
    input logic rst_n,
    input logic cmd_start,
    input logic cmd_abort,
    input logic [`CPO_BIST_CORES-1:0] offline_req,
    input logic [`CPO_BIST_CORES-1:0] offline_ack,
    input logic [`CPO_BIST_CORES-1:0] offline_deny,
    input logic run_start,
    input logic run_exit,
    input logic run_done,
    input logic exit_done,
    input logic fetch_start,
    input logic fetch_stop,
    input logic fetch_idle,
    input logic seq_idle,
    input logic seq_pending,
    input logic [`CPO_BIST_STEP_ID_W-1:0] seq_step,
    input logic test_done,
    input logic [`CPO_BIST_RES_W-1:0] test_result,
    input logic fixed,
    input logic offline_expired,
    input logic fetch_expired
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

    logic in_test;
    logic [`CPO_BIST_CORES-1:0] req_q;
    logic [`CPO_BIST_CORES-1:0] ack_q;
    logic [`CPO_BIST_CORES-1:0] deny_q;
    logic start_q;
    logic entered;
    logic fetch_running;

    // Keep the handshake's last values in flops of the checker, because Verilator mixes up $past
    // of a signal indexed inside a generate loop between the loop's copies
    always @(posedge clk) begin
        req_q   <= offline_req;
        ack_q   <= offline_ack;
        deny_q  <= offline_deny;
        start_q <= cmd_start;
    end

    // Track the test, its entry into test mode and the fetch
    always @(posedge clk) begin
        if (!rst_n) begin
            in_test <= 1'b0;
            entered <= 1'b0;
            fetch_running <= 1'b0;
        end else begin
            if (cmd_start) begin
                in_test <= 1'b1;
            end else if (test_done) begin
                in_test <= 1'b0;
            end
            if (run_start) begin
                entered <= 1'b1;
            end else if (!(|offline_req)) begin
                entered <= 1'b0;
            end
            if (fetch_start) begin
                fetch_running <= 1'b1;
            end else if (fetch_stop) begin
                fetch_running <= 1'b0;
            end
        end
    end

    // Check the outputs in and right after reset
    a_reset_quiet :
    assert property (disable iff (1'b0) !rst_n |=> offline_req == '0 && seq_idle && !test_done);

    // Check the start is taken only when idle
    a_start_when_idle :
    assert property (cmd_start |-> seq_idle && !seq_pending);

    a_one_request :
    assert property ($onehot0(offline_req));

    for (genvar core = 0; core < `CPO_BIST_CORES; core++) begin : g_core
        // Check the four-phase handshake
        a_request_held :
        assert property (offline_req[core] && !offline_ack[core] && !offline_deny[core]
            |=> offline_req[core]);

        a_request_falls_after_answer :
        assert property (disable iff ($sampled(reset_recent)) $past(
            rst_n
        ) && req_q[core] && !offline_req[core] |-> ack_q[core] || deny_q[core]);

        a_request_rises_answers_low :
        assert property (disable iff ($sampled(reset_recent)) $past(
            rst_n
        ) && !req_q[core] && offline_req[core] |-> !ack_q[core] && !deny_q[core]);

        a_request_rises_on_start :
        assert property (disable iff ($sampled(reset_recent)) !req_q[core] && offline_req[core] |-> start_q);
    end

    // Check a test that entered test mode releases the core only after the exit reset
    a_release_after_exit :
    assert property (disable iff ($sampled(reset_recent)) entered && (|offline_req) ##1 !(|offline_req) |-> $past(exit_done));

    a_enter_on_ack :
    assert property (disable iff ($sampled(reset_recent)) run_start |-> |(offline_req & $past(offline_ack)));

    // Check the result
    a_done_has_result :
    assert property (test_done |-> (test_result != `CPO_BIST_RES_NONE) &&
        (test_result <= `CPO_BIST_RES_ABORTED));

    a_done_in_test :
    assert property (test_done |-> in_test);

    a_done_pulse :
    assert property (test_done |=> !test_done);

    a_result_kept :
    assert property (disable iff ($sampled(reset_recent)) $past(fixed) && fixed |-> $stable(test_result));

    a_done_idle :
    assert property (test_done |-> seq_idle || seq_pending);

    a_idle_not_pending :
    assert property (seq_idle |-> !seq_pending);

    a_step_idle :
    assert property (seq_idle || seq_pending |-> seq_step == `CPO_BIST_ST_IDLE);

    a_offline_timeout_ends :
    assert property (
        offline_expired && (seq_step == `CPO_BIST_ST_OFFLINE)
        |=> test_done && (test_result == `CPO_BIST_RES_OFFLINE_TMO) && seq_pending);

    // Check the exit is asked for at once for an error, a timeout or an abort
    a_fetch_timeout_fixes :
    assert property (
        fetch_expired && entered && !fixed
        |=> fixed && ((test_result == `CPO_BIST_RES_FETCH_TMO) ||
        (test_result == `CPO_BIST_RES_FETCH_ERROR)));

    a_abort_fixes :
    assert property (cmd_abort && entered && !fixed |=> fixed);

    a_exit_asked :
    assert property (disable iff ($sampled(reset_recent)) $rose(fixed) && entered && !$past(run_done) && (|offline_req) |-> run_exit);

    // Check the fetch commands
    a_fetch_not_both :
    assert property (!(fetch_start && fetch_stop));

    a_fetch_stop_after_start :
    assert property (fetch_stop |-> fetch_running);

    a_fetch_start_entered :
    assert property (disable iff ($sampled(reset_recent)) fetch_start |-> $past(run_start));

    a_end_without_bursts :
    assert property (disable iff ($sampled(reset_recent)) test_done && entered |-> $past(fetch_idle));

    // Cover every result and the pending release
    for (genvar result = 1; result <= 8; result++) begin : g_result
        c_result :
        cover property (test_done && (test_result == result));
    end
    c_pending_release :
    cover property (seq_pending ##1 !seq_pending);
    c_drain_step :
    cover property (seq_step == `CPO_BIST_ST_DRAIN);

endmodule

bind cpo_bist_seq cpo_bist_seq_sva u_seq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_start(cmd_start),
    .cmd_abort(cmd_abort),
    .offline_req(offline_req),
    .offline_ack(offline_ack),
    .offline_deny(offline_deny),
    .run_start(run_start),
    .run_exit(run_exit),
    .run_done(run_done),
    .exit_done(exit_done),
    .fetch_start(fetch_start),
    .fetch_stop(fetch_stop),
    .fetch_idle(fetch_idle),
    .seq_idle(seq_idle),
    .seq_pending(seq_pending),
    .seq_step(seq_step),
    .test_done(test_done),
    .test_result(test_result),
    .fixed(fixed_reg),
    .offline_expired(offline_expired),
    .fetch_expired(fetch_expired)
);
