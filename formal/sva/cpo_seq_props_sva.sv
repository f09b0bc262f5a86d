// Sequencer request checks

`include "cpo_defs.vh"

module cpo_seq_props_sva (
    input logic clk,
    input logic rst_n,
    input logic mode_req_valid,
    input logic [`CPO_MODE_W-1:0] mode_req_mode,
    input logic mode_req_ready,
    input logic [4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log,
    input logic [`CPO_MODE_W-1:0] st_mode,
    input logic [`CPO_PH_W-1:0] st_phase,
    input logic st_queued,
    input logic [2*`CPO_TMO_LOG_W-1:0] cfg_tmo_written,
    input logic [1:0] offline_accept,
    input logic [1:0] offline_refuse,
    input logic [1:0] offline_ack,
    input logic [1:0] offline_deny,
    input logic [1:0] st_offline,
    input logic mode_start
);

    localparam int RETRY_MAX = 7;
    localparam int STEPS_MAX = 2 * (6 * (RETRY_MAX + 1) + 6);

    // Longest phase the settings allow
    int phase_max;

    always_comb begin
        phase_max = 0;
        for (int timer_class = 0; timer_class < 4; timer_class++) begin
            if ((1 << cfg_tmo_log[timer_class*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]) + 4 > phase_max)
                phase_max = (1 << cfg_tmo_log[timer_class*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]) + 4;
        end
    end

    // Follow one request at a time from the cycle it is taken
    logic track_valid;
    logic track_first;
    logic track_queued;
    logic [`CPO_MODE_W-1:0] track_mode;
    logic [`CPO_PH_W-1:0] phase_q;
    int track_steps;
    int phase_age;
    logic queued_now;
    logic track_done;
    logic pending;

    assign queued_now = track_first ? st_queued : (track_queued && st_queued);
    assign track_done = track_valid &&
        ((st_mode == `CPO_MODE_FAULT) || (!queued_now && (st_mode == track_mode)));
    assign pending = track_valid && !track_done;

    always_ff @(posedge clk) begin
        phase_q <= st_phase;
        if (!rst_n) begin
            track_valid <= 1'b0;
            track_first <= 1'b0;
            track_queued <= 1'b0;
            track_mode <= `CPO_MODE_SPLIT;
            track_steps <= 0;
            phase_age <= 0;
        end else begin
            if (!track_valid || track_done) begin
                track_valid <= mode_req_valid && mode_req_ready;
                track_first <= 1'b1;
                track_queued <= 1'b0;
                track_mode <= mode_req_mode;
                track_steps <= 0;
                phase_age <= 0;
            end else begin
                track_first <= 1'b0;
                track_queued <= queued_now;
                if (st_phase != phase_q) begin
                    track_steps <= track_steps + 1;
                    phase_age <= 0;
                end else begin
                    phase_age <= phase_age + 1;
                end
            end
        end
    end

    // Each waiting phase of a pending request ends within its timeout
    // Steady lock is left out because an exit there waits for the replay, which has no bound.
    a_phase_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending && (st_phase != `CPO_PH_SPLIT) && (st_phase != `CPO_PH_LOCK) |->
        phase_age < phase_max);

    // A request ends in its mode or in fault after a bounded number of phases
    a_phase_count :
    assert property (@(posedge clk) disable iff (!rst_n) pending |-> track_steps <= STEPS_MAX);

    c_request_ends :
    cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_done);

    // Follow one accepted offline request at a time
    logic offline_pending;
    logic offline_core;
    int offline_age;
    int offline_bound;
    logic offline_answered;

    assign offline_answered = offline_ack[offline_core] || offline_deny[offline_core];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            offline_pending <= 1'b0;
            offline_core <= 1'b0;
            offline_age <= 0;
            offline_bound <= 0;
        end else if (!offline_pending || offline_answered) begin
            offline_pending <= |offline_accept;
            offline_core <= offline_accept[1];
            offline_age <= 1;
            offline_bound <= (1 << cfg_tmo_written[0+:`CPO_TMO_LOG_W]) +
                (1 << cfg_tmo_written[`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]) + 3;
        end else begin
            offline_age <= offline_age + 1;
        end
    end

    // An accepted offline request is answered within both waits and three cycles
    a_offline_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        offline_pending && !offline_answered |-> offline_age < offline_bound);

    // A refused one is denied in the next cycle
    for (genvar core = 0; core < 2; core++) begin : g_offline
        a_offline_denied_next :
        assert property (@(posedge clk) disable iff (!rst_n)
            offline_refuse[core] |=> offline_deny[core]);
    end

    // No mode change starts while a core counts as offline
    a_offline_no_mode_change :
    assert property (@(posedge clk) disable iff (!rst_n) (st_offline != 2'b00) |-> !mode_start);

    c_offline_answered :
    cover property (@(posedge clk) disable iff (!rst_n) offline_pending && offline_answered);

endmodule

bind cpo_seq cpo_seq_props_sva u_seq_props_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mode_req_valid(mode_req_valid),
    .mode_req_mode(mode_req_mode),
    .mode_req_ready(mode_req_ready),
    .cfg_tmo_log(cfg_tmo_log),
    .st_mode(st_mode),
    .st_phase(st_phase),
    .st_queued(st_queued),
    .cfg_tmo_written(cfg_tmo_written),
    .offline_accept(offline_accept),
    .offline_refuse(offline_refuse),
    .offline_ack(offline_ack),
    .offline_deny(offline_deny),
    .st_offline(st_offline),
    .mode_start(start_entry || start_exit || clear_start)
);
