// BIST test waveform checks

`include "cpo_bist_defs.vh"

module cpo_bist_occ_sva (
    input logic clk,
    input logic rst_n,
    input logic run_start,
    input logic run_exit,
    input logic run_done,
    input logic exit_done,
    input logic step_wait,
    input logic [`CPO_BIST_MODE_W-1:0] act_mode,
    input logic [`CPO_BIST_PULSES_W-1:0] act_pulses,
    input logic [`CPO_BIST_SETTLE_W-1:0] act_settle,
    input logic [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    input logic [`CPO_BIST_INIT_W-1:0] act_init,
    input logic [`CPO_BIST_LENGTH_W-1:0] act_length,
    input logic [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    input logic test_mode_next,
    input logic scan_en_next,
    input logic clk_en_next,
    input logic core_reset_next,
    input logic strobe,
    input logic init_step,
    input logic take,
    input logic [1:0] src_sel,
    input logic gen_seed,
    input logic gen_clear,
    input logic inject_en,
    input logic misr_clear,
    input logic misr_en,
    input logic chain_check,
    input logic [`CPO_BIST_PATTERNS_W-1:0] patterns_done,
    input logic [2:0] phase,
    input logic [`CPO_BIST_SEG_W-1:0] segment
);

    // Waveform phases of the unit
    localparam logic [2:0] PH_IDLE = 3'd0;
    localparam logic [2:0] PH_STEP = 3'd2;
    localparam logic [2:0] PH_TAIL = 3'd3;
    localparam logic [2:0] PH_CAPTURE = 3'd4;
    localparam logic [2:0] PH_COMPARE = 3'd5;
    localparam logic [2:0] PH_EXIT = 3'd6;

    localparam int COUNT_LIMIT = 1 << 20;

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

    // Port of the core under test, as the port unit registers it
    logic test_mode_q;
    logic scan_en_q;
    logic clk_en_q;
    logic reset_q;

    // Independent counts of the waveform
    int   enter_pos;
    int   capture_pos;
    int   step_run;
    logic step_waited;
    int   segment_strobes;
    int   segment_inits;
    int   reset_run;

    int   settle;
    int   pulses;
    int   divider;
    int   length;
    int   init_steps;
    logic final_cycle;
    logic det;

    assign settle = int'(act_settle);
    assign pulses = int'(act_pulses);
    assign divider = int'(act_divider);
    assign length = int'(act_length);
    assign det = (act_mode == `CPO_BIST_MODE_DET);
    assign init_steps = det ? int'(act_init) : 0;
    assign final_cycle = strobe || init_step;

    always @(posedge clk) begin
        if (!rst_n) begin
            test_mode_q <= 1'b0;
            scan_en_q <= 1'b0;
            clk_en_q <= 1'b1;
            reset_q <= 1'b0;
            enter_pos <= 0;
            capture_pos <= 0;
            step_run <= 0;
            step_waited <= 1'b0;
            segment_strobes <= 0;
            segment_inits <= 0;
            reset_run <= 0;
        end else begin
            test_mode_q <= test_mode_next;
            scan_en_q <= scan_en_next;
            clk_en_q <= clk_en_next;
            reset_q <= core_reset_next;

            // Count the cycles from entry, as the next cycle's port values arrive
            if (!test_mode_next) begin
                enter_pos <= 0;
            end else if (!test_mode_q) begin
                enter_pos <= 1;
            end else if (enter_pos < COUNT_LIMIT) begin
                enter_pos <= enter_pos + 1;
            end

            // Count the capture cycles from the fall of scan enable
            if (!test_mode_next) begin
                capture_pos <= 0;
            end else if ((capture_pos != 0) && (capture_pos < 2 * settle + pulses)) begin
                capture_pos <= capture_pos + 1;
            end else if (!scan_en_next) begin
                capture_pos <= 1;
            end else begin
                capture_pos <= 0;
            end

            // Count the cycles of each step
            if ((phase != PH_STEP) || final_cycle) begin
                step_run <= 0;
                step_waited <= 1'b0;
            end else begin
                step_run <= step_run + 1;
                step_waited <= step_waited || step_wait;
            end

            // Count the steps of each segment
            if (phase != PH_STEP) begin
                segment_strobes <= 0;
                segment_inits   <= 0;
            end else begin
                segment_strobes <= segment_strobes + int'(strobe);
                segment_inits   <= segment_inits + int'(init_step);
            end

            // Count the reset cycles of the exit
            reset_run <= reset_q ? reset_run + 1 : 0;
        end
    end

    // Check the strobe and the initialization step against the port
    a_strobe_is_shift :
    assert property (disable iff ($sampled(reset_recent)) strobe == (test_mode_q && scan_en_q && clk_en_q));

    a_init_step_gated :
    assert property (disable iff ($sampled(reset_recent)) init_step |-> test_mode_q && scan_en_q && !clk_en_q && det && !strobe);

    a_take_with_step :
    assert property (take |-> final_cycle && inject_en && (phase == PH_STEP) &&
        (segment == `CPO_BIST_SEG_LOAD));

    a_take_every_load_step :
    assert property (final_cycle && det && (segment == `CPO_BIST_SEG_LOAD) |-> take);

    a_wait_gated :
    assert property (disable iff ($sampled(reset_recent)) step_wait |-> test_mode_q && scan_en_q && !clk_en_q);

    a_controls_off_step :
    assert property (gen_seed || gen_clear || misr_clear |-> !final_cycle);

    // Check the clock is gated only in test mode and the core reset runs with the clock
    a_clock_gated_in_test :
    assert property (disable iff ($sampled(reset_recent)) !clk_en_q |-> test_mode_q);

    a_reset_clock_running :
    assert property (disable iff ($sampled(reset_recent)) reset_q |-> clk_en_q && !test_mode_q && !scan_en_q);

    // Check the entry settle
    a_enter_from_start :
    assert property (disable iff ($sampled(reset_recent)) $rose(test_mode_q) |-> $past(run_start) && scan_en_q && !clk_en_q);

    a_enter_settle :
    assert property (disable iff ($sampled(reset_recent)) test_mode_q && (enter_pos <= settle) |-> scan_en_q && !clk_en_q);

    // Check the capture table
    a_capture_after_strobe :
    assert property (disable iff ($sampled(reset_recent)) capture_pos == 1 |-> $past(strobe));

    a_capture_counted :
    assert property (disable iff ($sampled(reset_recent)) test_mode_q && !scan_en_q |-> capture_pos != 0);

    a_capture_settle_low :
    assert property (disable iff ($sampled(reset_recent)) (capture_pos != 0) && (capture_pos <= settle) |-> !scan_en_q && !clk_en_q);

    a_capture_pulses :
    assert property (disable iff ($sampled(reset_recent)) 
        (capture_pos > settle) && (capture_pos <= settle + pulses)
        |-> !scan_en_q && clk_en_q);

    a_capture_settle_high :
    assert property (disable iff ($sampled(reset_recent)) (capture_pos > settle + pulses) |-> scan_en_q && !clk_en_q);

    a_capture_then_step :
    assert property (
        capture_pos == 2 * settle + pulses |=> (phase == PH_STEP) || (phase == PH_EXIT));

    // Check every step lasts the divider, and a due step waits only in its last cycle
    a_step_length :
    assert property ((phase == PH_STEP) && final_cycle && !step_waited |-> step_run + 1 == divider);

    a_step_wait_due :
    assert property (step_wait |-> step_run + 1 >= divider);

    a_step_no_bubble :
    assert property ((phase == PH_STEP) && (divider == 1) && !step_wait |-> final_cycle);

    // Check the steps of each segment
    a_load_steps :
    assert property (disable iff ($sampled(reset_recent)) $past(
        (phase == PH_STEP) && (segment == `CPO_BIST_SEG_LOAD)
    ) && (phase == PH_CAPTURE) |-> (segment_strobes == length + `CPO_BIST_PIPE) &&
        (segment_inits == init_steps));

    a_chain_steps :
    assert property (disable iff ($sampled(reset_recent)) $past(
        (phase == PH_STEP) && (segment == `CPO_BIST_SEG_CHAIN)
    ) && (phase == PH_TAIL) |-> segment_strobes == 2 * length + `CPO_BIST_PIPE);

    a_unload_steps :
    assert property (disable iff ($sampled(reset_recent)) $past(
        (phase == PH_STEP) && (segment == `CPO_BIST_SEG_UNLOAD)
    ) && (phase == PH_COMPARE) |-> (segment_strobes == length + `CPO_BIST_PIPE) &&
        (patterns_done == act_patterns));

    a_chain_check_window :
    assert property (
        strobe && (segment == `CPO_BIST_SEG_CHAIN)
        |-> chain_check == (segment_strobes + 1 >= length + `CPO_BIST_PIPE + 1));

    a_chain_source :
    assert property (strobe |-> (src_sel == 2'd1) == (segment == `CPO_BIST_SEG_CHAIN));

    a_unload_source :
    assert property (strobe |-> (src_sel == 2'd2) == (segment == `CPO_BIST_SEG_UNLOAD));

    a_signature_from_second_load :
    assert property (
        strobe && (segment != `CPO_BIST_SEG_CHAIN) |-> misr_en == (patterns_done != '0));

    a_no_signature_in_chain :
    assert property (strobe && (segment == `CPO_BIST_SEG_CHAIN) |-> !misr_en);

    // Check the exit
    a_exit_on_request :
    assert property (disable iff ($sampled(reset_recent)) run_exit && (phase != PH_IDLE) && (phase != PH_EXIT) |=> reset_q);

    a_exit_reset_length :
    assert property (disable iff ($sampled(reset_recent)) exit_done |-> (reset_run == `CPO_BIST_RESET_CYCLES) && !reset_q &&
        !test_mode_q && clk_en_q);

    a_reset_bounded :
    assert property (reset_run <= `CPO_BIST_RESET_CYCLES);

    a_done_then_exit :
    assert property (run_done |-> !test_mode_next && core_reset_next);

    // Cover the waveform's shapes
    c_step_wait :
    cover property (step_wait ##1 strobe);
    c_init_step :
    cover property (init_step && take);
    c_two_pulses :
    cover property (capture_pos == settle + 2 && pulses == 2);
    c_longest_step :
    cover property ((phase == PH_STEP) && strobe && (step_run == `CPO_BIST_DIVIDER_MAX - 1));
    c_exit_on_request :
    cover property (run_exit && (phase == PH_STEP));
    c_exit_done :
    cover property (exit_done);

endmodule

bind cpo_bist_occ cpo_bist_occ_sva u_occ_sva (
    .clk(clk),
    .rst_n(rst_n),
    .run_start(run_start),
    .run_exit(run_exit),
    .run_done(run_done),
    .exit_done(exit_done),
    .step_wait(step_wait),
    .act_mode(act_mode),
    .act_pulses(act_pulses),
    .act_settle(act_settle),
    .act_divider(act_divider),
    .act_init(act_init),
    .act_length(act_length),
    .act_patterns(act_patterns),
    .test_mode_next(test_mode_next),
    .scan_en_next(scan_en_next),
    .clk_en_next(clk_en_next),
    .core_reset_next(core_reset_next),
    .strobe(strobe),
    .init_step(init_step),
    .take(take),
    .src_sel(src_sel),
    .gen_seed(gen_seed),
    .gen_clear(gen_clear),
    .inject_en(inject_en),
    .misr_clear(misr_clear),
    .misr_en(misr_en),
    .chain_check(chain_check),
    .patterns_done(patterns_done),
    .phase(phase_reg),
    .segment(segment_reg)
);
