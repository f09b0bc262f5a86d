// Sequencer checks

`include "cpo_defs.vh"

module cpo_seq_sva (
    input logic clk,
    input logic rst_n,
    input logic mode_req_valid,
    input logic [`CPO_MODE_W-1:0] mode_req_mode,
    input logic mode_req_ready,
    input logic fault_clear,
    input logic clear_ready,
    input logic [4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log,
    input logic cfg_load,
    input logic [1:0] core_drain_ack,
    input logic [1:0] core_flush_ack,
    input logic drain_req_p,
    input logic drain_req_c,
    input logic flush_req_p,
    input logic flush_req_c,
    input logic [1:0] offline_req,
    input logic [1:0] offline_ack,
    input logic [1:0] offline_deny,
    input logic [1:0] offline_isolate,
    input logic [1:0] st_offline,
    input logic [1:0] ev_offline_deny,
    input logic offline_release,
    input logic lock_active,
    input logic rep_record,
    input logic chk_direct,
    input logic chk_cut,
    input logic irq_freeze,
    input logic cmp_enable,
    input logic gate_discard,
    input logic align_start,
    input logic [1:0] align_op,
    input logic boot_take,
    input logic exit_active,
    input logic ckpt_start,
    input logic ckpt_restore,
    input logic rb_start,
    input logic ckpt_abort,
    input logic restore_busy,
    input logic log_replaying,
    input logic [`CPO_MODE_W-1:0] st_mode,
    input logic [`CPO_PH_W-1:0] st_phase,
    input logic st_queued,
    input logic ev_ckpt,
    input logic ev_rollback,
    input logic ev_entry,
    input logic ev_exit,
    input logic fault_event,
    input logic [`CPO_CAUSE_W-1:0] fault_cause,
    input logic [`CPO_TMO_LOG_MAX:0] tmo_count,
    input logic [`CPO_TMO_LOG_MAX:0] tmo_mask
);

    logic steady_phase;
    logic align_phase;
    logic compare_phase;
    logic log_replaying_q;

    assign steady_phase = (st_phase == `CPO_PH_SPLIT) || (st_phase == `CPO_PH_LOCK);
    assign compare_phase = (st_phase == `CPO_PH_CK_COMPARE);
    assign align_phase = (st_phase == `CPO_PH_EN_COPY) || (st_phase == `CPO_PH_EX_WRITE) ||
        (st_phase == `CPO_PH_FC_WRITE);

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

    always @(posedge clk) log_replaying_q <= log_replaying;

    // Check settings and requests from the register file
    for (genvar timer_class = 0; timer_class < 4; timer_class++) begin : g_tmo_range
        a_tmo_range :
        assert property (
            (cfg_tmo_log[timer_class*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] >= `CPO_TMO_LOG_MIN) &&
            (cfg_tmo_log[timer_class*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] <= `CPO_TMO_LOG_MAX));
    end

    a_request_mode :
    assert property (
        mode_req_valid |-> (mode_req_mode == `CPO_MODE_SPLIT) || (mode_req_mode == `CPO_MODE_LOCK));

    // Check the request queue
    a_ready_in_reset :
    assert property (disable iff (1'b0) !rst_n |=> !mode_req_ready);

    a_ready_rule :
    assert property (disable iff ($sampled(reset_recent)) mode_req_ready ==
        (!st_queued && (st_mode != `CPO_MODE_FAULT) && (st_offline == 2'b00)));

    a_busy_request_queued :
    assert property (
        mode_req_valid && mode_req_ready && !steady_phase && !fault_event
        |=> st_queued || (st_mode == `CPO_MODE_FAULT) || (st_phase == `CPO_PH_EX_FLUSH));

    // A queued exit may be served by the checkpoint it waited behind
    a_queue_kept :
    assert property (st_queued && !steady_phase
        |=> st_queued || (st_mode == `CPO_MODE_FAULT) || (st_phase == `CPO_PH_EX_FLUSH));

    // Check one-cycle pulses
    a_pulse_align_start :
    assert property (align_start |=> !align_start);
    a_pulse_ckpt_start :
    assert property (ckpt_start |=> !ckpt_start);
    a_pulse_ckpt_restore :
    assert property (ckpt_restore |=> !ckpt_restore);
    a_pulse_rb_start :
    assert property (rb_start |=> !rb_start);
    a_pulse_ckpt_abort :
    assert property (ckpt_abort |=> !ckpt_abort);
    a_pulse_cfg_load :
    assert property (cfg_load |=> !cfg_load);
    a_pulse_ev_ckpt :
    assert property (ev_ckpt |=> !ev_ckpt);
    a_pulse_ev_rollback :
    assert property (ev_rollback |=> !ev_rollback);
    a_pulse_ev_entry :
    assert property (ev_entry |=> !ev_entry);
    a_pulse_ev_exit :
    assert property (ev_exit |=> !ev_exit);
    a_pulse_fault_event :
    assert property (fault_event |=> !fault_event);

    // Check handshake order with the cores
    a_flush_under_drain_p :
    assert property (flush_req_p |-> drain_req_p);

    a_flush_under_drain_c :
    assert property (flush_req_c && chk_direct |-> drain_req_c);

    // An offline flush may also end in a timeout, with the deny. The acks of an isolated core
    // are ignored, because the core is reset under test.
    a_flush_held_p :
    assert property (flush_req_p && !core_flush_ack[0] && !offline_isolate[0]
        |=> flush_req_p || offline_deny[0]);

    a_flush_held_c :
    assert property (flush_req_c && chk_direct && !core_flush_ack[1] && !offline_isolate[1]
        |=> flush_req_c || offline_deny[1]);

    a_freeze_while_drained :
    assert property ((drain_req_p && !st_offline[0]) || (chk_direct && drain_req_c && !st_offline[1])
        |-> irq_freeze);

    // Check the offline handshakes
    for (genvar core = 0; core < 2; core++) begin : g_offline
        a_offline_answer_one :
        assert property (!(offline_ack[core] && offline_deny[core]));

        a_offline_drained :
        assert property (st_offline[core] && !offline_release |->
            ((core == 0) ? drain_req_p : drain_req_c));

        a_offline_ack_flushed :
        assert property (offline_ack[core] && !offline_release |->
            st_offline[core] && offline_isolate[core] &&
            ((core == 0) ? flush_req_p : flush_req_c));

        a_offline_ack_rise :
        assert property (disable iff ($sampled(reset_recent)) $rose(offline_ack[core]) |-> $past(core_flush_ack[core]));

        a_offline_deny_held :
        assert property (offline_deny[core] && offline_req[core] |=> offline_deny[core]);

        a_offline_deny_event :
        assert property (disable iff ($sampled(reset_recent)) ev_offline_deny[core] == $rose(offline_deny[core]));

        a_offline_deny_ends_window :
        assert property (disable iff ($sampled(reset_recent)) $rose(offline_deny[core]) |-> !st_offline[core]);

        c_offline_ack :
        cover property (disable iff ($sampled(reset_recent)) $rose(offline_ack[core]));
        c_offline_timeout :
        cover property (disable iff ($sampled(reset_recent)) $rose(offline_deny[core]) && $past(st_offline[core]));
    end

    a_offline_one_core :
    assert property (st_offline != 2'b11);

    a_offline_split_only :
    assert property (st_offline != 2'b00 |-> !lock_active && !st_queued &&
        ((st_phase == `CPO_PH_SPLIT) || (st_phase == `CPO_PH_FAULT)));

    a_offline_no_clear :
    assert property (st_offline != 2'b00 |-> !clear_ready && !fault_clear);

    c_offline_fault :
    cover property (fault_event && (st_offline != 2'b00));

    // Check control invariants
    a_compare_only_locked :
    assert property (cmp_enable |-> lock_active);

    a_cut_is_direct :
    assert property (chk_cut |-> chk_direct);

    a_direct_outside_lock :
    assert property (!lock_active |-> chk_direct);

    a_lock_mode :
    assert property (
        lock_active |-> (st_mode == `CPO_MODE_LOCK) ||
        ((st_mode == `CPO_MODE_FAULT) && (st_phase == `CPO_PH_FAULT)));

    a_phase_code :
    assert property ((st_phase <= `CPO_PH_FC_RELEASE) && (st_phase != `CPO_PH_EN_VERIFY));

    a_discard_rises_locked :
    assert property (disable iff ($sampled(reset_recent)) $rose(gate_discard) |-> lock_active);

    // Hold the primary from the discard on, so no read it can retire loses the epoch's bytes
    a_discard_holds_primary :
    assert property (disable iff ($sampled(reset_recent)) $rose(gate_discard) |-> drain_req_p);

    // Check the release cycles
    a_entry_release :
    assert property (disable iff ($sampled(reset_recent)) 
        ev_entry |-> lock_active && cmp_enable && !chk_direct && !drain_req_p &&
        (st_phase == `CPO_PH_EN_RELEASE) && (st_mode == `CPO_MODE_LOCK) &&
        (!irq_freeze || log_replaying_q));

    a_rollback_release :
    assert property (
        st_phase == `CPO_PH_RB_RELEASE |-> lock_active && cmp_enable && !chk_direct && !chk_cut &&
        !gate_discard && !drain_req_p && rep_record);

    a_exit_release :
    assert property (
        ev_exit |-> !lock_active && !cmp_enable && chk_direct && !drain_req_p && !drain_req_c &&
        (st_mode == `CPO_MODE_SPLIT));

    a_clear_release :
    assert property (
        st_phase == `CPO_PH_FC_RELEASE |-> !lock_active && !drain_req_p && !drain_req_c &&
        !gate_discard && !chk_cut && (st_mode == `CPO_MODE_SPLIT));

    // Check rollback and fault entry
    a_rollback_start :
    assert property (
        rb_start |-> ev_rollback && gate_discard && chk_cut && !cmp_enable && !rep_record &&
        drain_req_p && drain_req_c);

    a_abort_in_fault :
    assert property (ckpt_abort |-> (st_phase == `CPO_PH_FAULT) && !rb_start);

    a_abort_every_fault :
    assert property (fault_event == ckpt_abort);

    a_fault_event_cause :
    assert property (
        fault_event |-> (fault_cause != `CPO_CAUSE_NONE) && (st_mode == `CPO_MODE_FAULT));

    a_fault_discards_lock :
    assert property (fault_event && lock_active |-> gate_discard);

    a_fault_leaves_lock :
    assert property (st_phase == `CPO_PH_FAULT |=> !lock_active);

    a_fault_drains :
    assert property (
        st_mode == `CPO_MODE_FAULT && (st_phase != `CPO_PH_FC_RELEASE) |->
        drain_req_p && drain_req_c && chk_direct && !cmp_enable);

    // Check the fault clear against a new fault
    a_clear_ready_rule :
    assert property (clear_ready |-> (st_phase == `CPO_PH_FAULT) && !fault_event);

    a_clear_ready_no_fault :
    assert property (clear_ready |=> !fault_event);

    a_clear_needs_ready :
    assert property (fault_clear |-> clear_ready);

    a_clear_taken :
    assert property (fault_clear |=> st_phase == `CPO_PH_FC_DRAIN);

    // Check the clear's writes wait for a stopped restore
    a_clear_restore_over :
    assert property (
        (st_phase == `CPO_PH_FC_FLUSH) || (st_phase == `CPO_PH_FC_WRITE) |-> !restore_busy);

    a_clear_align_after_restore :
    assert property (align_start && (align_op == 2'd2) |-> !restore_busy);

    // Check unit starts
    a_align_start_phase :
    assert property (align_start |-> align_phase && (&core_drain_ack));

    a_align_op_code :
    assert property (align_start |-> align_op != 2'd3);

    a_ckpt_start_phase :
    assert property (
        ckpt_start |-> (st_phase == `CPO_PH_CK_COMPARE) && drain_req_p && (&core_drain_ack));

    a_restore_phase :
    assert property (
        ckpt_restore |-> (st_phase == `CPO_PH_RB_RESTORE) && drain_req_p && drain_req_c);

    // Check the phase timer
    a_timer_bound :
    assert property (tmo_count <= tmo_mask);

    // Cover the corner cases
    c_entry :
    cover property (ev_entry);
    // Check an exit after its commit neither compares nor rolls back
    a_exit_no_rollback :
    assert property (
        ((st_phase == `CPO_PH_EX_FLUSH) || (st_phase == `CPO_PH_EX_WRITE) ||
         (st_phase == `CPO_PH_EX_RELEASE)) |-> !cmp_enable && !rb_start);

    // Check the boot addresses are taken as an exit or a clear starts
    a_boot_take_exit :
    assert property (disable iff ($sampled(reset_recent)) $rose(exit_active) |-> boot_take);

    a_boot_take_clear :
    assert property (disable iff ($sampled(reset_recent)) (st_phase == `CPO_PH_FC_DRAIN) && $past(st_phase == `CPO_PH_FAULT) |-> boot_take);

    a_boot_take_cause :
    assert property (disable iff ($sampled(reset_recent)) boot_take |-> $rose(exit_active) || (st_phase == `CPO_PH_FC_DRAIN) ||
        (st_phase == `CPO_PH_FAULT));

    c_exit :
    cover property (ev_exit);
    c_request_during_rollback :
    cover property (mode_req_valid && mode_req_ready && (st_phase == `CPO_PH_RB_RESTORE));
    c_request_during_checkpoint :
    cover property (mode_req_valid && mode_req_ready && (st_phase == `CPO_PH_CK_COMPARE));
    c_mismatch_in_compare :
    cover property (disable iff ($sampled(reset_recent)) rb_start && $past(compare_phase));
    c_fault_from_lock :
    cover property (fault_event && lock_active);
    c_clear_refused :
    cover property (disable iff ($sampled(reset_recent)) (st_phase == `CPO_PH_FAULT) && !clear_ready && $past(st_phase == `CPO_PH_FAULT));
    c_restore_fault :
    cover property (disable iff ($sampled(reset_recent)) fault_event && $past(st_phase == `CPO_PH_RB_RESTORE));
    c_clear_waits_ckpt :
    cover property ((st_phase == `CPO_PH_FC_DRAIN) && (&core_drain_ack) && restore_busy);
    c_timeout :
    cover property (
        fault_event && (fault_cause >= `CPO_CAUSE_TMO_DRAIN) &&
        (fault_cause <= `CPO_CAUSE_TMO_GATE));

endmodule

bind cpo_seq cpo_seq_sva u_seq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mode_req_valid(mode_req_valid),
    .mode_req_mode(mode_req_mode),
    .mode_req_ready(mode_req_ready),
    .fault_clear(fault_clear),
    .clear_ready(clear_ready),
    .cfg_tmo_log(cfg_tmo_log),
    .cfg_load(cfg_load),
    .core_drain_ack(core_drain_ack),
    .core_flush_ack(core_flush_ack),
    .drain_req_p(drain_req_p),
    .drain_req_c(drain_req_c),
    .flush_req_p(flush_req_p),
    .flush_req_c(flush_req_c),
    .offline_req(offline_req),
    .offline_ack(offline_ack),
    .offline_deny(offline_deny),
    .offline_isolate(offline_isolate),
    .st_offline(st_offline),
    .ev_offline_deny(ev_offline_deny),
    .offline_release(offline_state_reg == OFFLINE_RELEASE),
    .lock_active(lock_active),
    .rep_record(rep_record),
    .chk_direct(chk_direct),
    .chk_cut(chk_cut),
    .irq_freeze(irq_freeze),
    .cmp_enable(cmp_enable),
    .gate_discard(gate_discard),
    .align_start(align_start),
    .align_op(align_op),
    .boot_take(boot_take),
    .exit_active(exit_active_reg),
    .ckpt_start(ckpt_start),
    .ckpt_restore(ckpt_restore),
    .rb_start(rb_start),
    .ckpt_abort(ckpt_abort),
    .restore_busy(restore_busy),
    .log_replaying(log_replaying),
    .st_mode(st_mode),
    .st_phase(st_phase),
    .st_queued(st_queued),
    .ev_ckpt(ev_ckpt),
    .ev_rollback(ev_rollback),
    .ev_entry(ev_entry),
    .ev_exit(ev_exit),
    .fault_event(fault_event),
    .fault_cause(fault_cause),
    .tmo_count(tmo_count_reg),
    .tmo_mask(tmo_mask_reg)
);
