// Logic BIST test waveform

`include "cpo_bist_defs.vh"

module cpo_bist_occ (
    input wire clk,
    input wire rst_n,

    // Sequencer
    input wire cmd_start,
    input wire run_start,
    input wire run_exit,
    output wire run_done,
    output wire exit_done,
    output wire step_wait,
    output wire [`CPO_BIST_STEP_ID_W-1:0] occ_step,

    // Active settings
    input wire [`CPO_BIST_MODE_W-1:0] act_mode,
    input wire act_chain_first,
    input wire [`CPO_BIST_PULSES_W-1:0] act_pulses,
    input wire [`CPO_BIST_SETTLE_W-1:0] act_settle,
    input wire [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    input wire [`CPO_BIST_INIT_W-1:0] act_init,
    input wire [`CPO_BIST_LENGTH_W-1:0] act_length,
    input wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns,

    // Stream and chain check
    input wire stream_ready,
    input wire chain_fail,

    // Test port values for the next cycle
    output reg test_mode_next,
    output reg scan_en_next,
    output reg clk_en_next,
    output reg core_reset_next,

    // Scan path controls
    output wire strobe,
    output wire init_step,
    output wire take,
    output wire [1:0] src_sel,
    output wire gen_seed,
    output wire gen_clear,
    output wire inject_en,
    output wire test_start,
    output wire misr_clear,
    output wire misr_en,
    output wire chain_check,
    output wire [`CPO_BIST_PATTERNS_W-1:0] patterns_done
);

    localparam STEP_W = `CPO_BIST_STEP_W;
    localparam COUNT_W = 6;
    localparam GATE_W = `CPO_BIST_DIVIDER_W - 1;

    // Waveform phases
    localparam [2:0] PH_IDLE = 3'd0;
    localparam [2:0] PH_ENTER = 3'd1;
    localparam [2:0] PH_STEP = 3'd2;
    localparam [2:0] PH_TAIL = 3'd3;
    localparam [2:0] PH_CAPTURE = 3'd4;
    localparam [2:0] PH_COMPARE = 3'd5;
    localparam [2:0] PH_EXIT = 3'd6;

    // Capture parts
    localparam [1:0] CAP_SETTLE_LOW = 2'd0;
    localparam [1:0] CAP_PULSE = 2'd1;
    localparam [1:0] CAP_SETTLE_HIGH = 2'd2;

    // Stimulus sources
    localparam [1:0] SRC_GEN = 2'd0;
    localparam [1:0] SRC_CHAIN = 2'd1;
    localparam [1:0] SRC_ZERO = 2'd2;

    // The chain check result is final on the third cycle after the last checked strobe
    localparam [COUNT_W-1:0] CHAIN_TAIL_LAST = 6'd2;
    localparam [COUNT_W-1:0] EXIT_LAST = `CPO_BIST_RESET_CYCLES;

    // Targets taken at the start
    reg det_reg;
    reg chain_first_reg;
    reg chain_only_reg;
    reg divider_one_reg;
    reg has_init_reg;
    reg [GATE_W-1:0] gate_last_reg;
    reg [`CPO_BIST_SETTLE_W-1:0] settle_last_reg;
    reg [`CPO_BIST_PULSES_W-1:0] pulse_last_reg;
    reg [`CPO_BIST_INIT_W-1:0] init_last_reg;
    reg [STEP_W-1:0] shift_last_reg;
    reg [STEP_W-1:0] chain_last_reg;

    // Position in the waveform
    reg [2:0] phase_reg;
    reg [2:0] phase_next;
    reg [1:0] part_reg;
    reg [1:0] part_next;
    reg [`CPO_BIST_SEG_W-1:0] segment_reg;
    reg [`CPO_BIST_SEG_W-1:0] segment_next;
    reg [COUNT_W-1:0] count_reg;
    reg [COUNT_W-1:0] count_next;
    reg [GATE_W-1:0] gate_count_reg;
    reg [GATE_W-1:0] gate_count_next;
    reg [STEP_W-1:0] step_count_reg;
    reg [STEP_W-1:0] step_count_next;
    reg [STEP_W-1:0] step_last_reg;
    reg [STEP_W-1:0] step_last_next;
    reg [`CPO_BIST_INIT_W-1:0] init_count_reg;
    reg [`CPO_BIST_INIT_W-1:0] init_count_next;
    reg in_init_reg;
    reg in_init_next;
    reg check_zone_reg;
    reg check_zone_next;

    // Scan path controls
    reg strobe_reg;
    reg strobe_next;
    reg init_step_reg;
    reg init_step_next;
    reg take_reg;
    reg take_next;
    reg wait_reg;
    reg wait_next;
    reg [1:0] src_sel_reg;
    reg [1:0] src_sel_next;
    reg gen_seed_reg;
    reg gen_seed_next;
    reg gen_clear_reg;
    reg gen_clear_next;
    reg test_start_reg;
    reg misr_clear_reg;
    reg misr_clear_next;
    reg misr_en_reg;
    reg misr_en_next;
    reg run_done_reg;
    reg run_done_next;
    reg exit_done_reg;
    reg [`CPO_BIST_STEP_ID_W-1:0] step_reg;
    reg [`CPO_BIST_STEP_ID_W-1:0] step_next;
    reg [`CPO_BIST_PATTERNS_W-1:0] patterns_done_reg;

    // Step planning
    reg step_first;
    reg final_try;
    reg needs_data;

    wire final_cycle;
    wire step_last;
    wire pulse_last;
    wire exit_now;

    assign final_cycle = strobe_reg || init_step_reg;
    assign step_last = (step_count_reg == step_last_reg);
    assign pulse_last = (phase_reg == PH_CAPTURE) && (part_reg == CAP_PULSE) &&
        (count_reg == {COUNT_W{1'b0}});
    assign exit_now = run_exit && (phase_reg != PH_IDLE) && (phase_reg != PH_EXIT);

    // Take the targets when a test starts
    always @(posedge clk) begin
        if (!rst_n) begin
            det_reg <= 1'b0;
            chain_first_reg <= 1'b0;
            chain_only_reg <= 1'b0;
            divider_one_reg <= 1'b1;
            has_init_reg <= 1'b0;
            gate_last_reg <= {GATE_W{1'b0}};
            settle_last_reg <= {`CPO_BIST_SETTLE_W{1'b0}};
            pulse_last_reg <= {`CPO_BIST_PULSES_W{1'b0}};
            init_last_reg <= {`CPO_BIST_INIT_W{1'b0}};
            shift_last_reg <= {STEP_W{1'b0}};
            chain_last_reg <= {STEP_W{1'b0}};
        end else if (cmd_start) begin
            det_reg <= (act_mode == `CPO_BIST_MODE_DET);
            chain_first_reg <= (act_mode == `CPO_BIST_MODE_CHAIN) || act_chain_first;
            chain_only_reg <= (act_mode == `CPO_BIST_MODE_CHAIN);
            divider_one_reg <= (act_divider == 5'd1);
            has_init_reg <= (act_mode == `CPO_BIST_MODE_DET) && (act_init != 4'd0);
            gate_last_reg <= act_divider[GATE_W-1:0] - 4'd2;
            settle_last_reg <= act_settle - 4'd1;
            pulse_last_reg <= act_pulses - 2'd1;
            init_last_reg <= act_init - 4'd1;
            shift_last_reg <= {1'b0, act_length} + 18'd1;
            chain_last_reg <= {act_length, 1'b1};
        end
    end

    // Sequence the phases and steps
    always @* begin
        phase_next = phase_reg;
        part_next = part_reg;
        segment_next = segment_reg;
        count_next = count_reg;
        gate_count_next = gate_count_reg;
        step_count_next = step_count_reg;
        step_last_next = step_last_reg;
        init_count_next = init_count_reg;
        in_init_next = in_init_reg;
        check_zone_next = check_zone_reg;
        src_sel_next = src_sel_reg;
        misr_en_next = misr_en_reg;
        gen_seed_next = 1'b0;
        gen_clear_next = 1'b0;
        misr_clear_next = 1'b0;
        run_done_next = 1'b0;
        step_first = 1'b0;
        final_try = 1'b0;

        case (phase_reg)
            PH_IDLE: begin
                if (run_start) begin
                    // Enter test mode and prepare the generator and the signature
                    phase_next = PH_ENTER;
                    count_next = {2'd0, settle_last_reg};
                    gen_seed_next = !det_reg;
                    gen_clear_next = det_reg;
                    misr_clear_next = 1'b1;
                    misr_en_next = 1'b0;
                end
            end

            PH_ENTER: begin
                if (count_reg == {COUNT_W{1'b0}}) begin
                    phase_next   = PH_STEP;
                    segment_next = chain_first_reg ? `CPO_BIST_SEG_CHAIN : `CPO_BIST_SEG_LOAD;
                    step_first   = 1'b1;
                end else begin
                    count_next = count_reg - 1'b1;
                end
            end

            PH_STEP: begin
                if (final_cycle) begin
                    if (in_init_reg) begin
                        // Leave the initialization steps after the last one
                        if (init_count_reg == init_last_reg) begin
                            in_init_next = 1'b0;
                        end
                        init_count_next = init_count_reg + 1'b1;
                        step_first = 1'b1;
                    end else if (step_last) begin
                        case (segment_reg)
                            `CPO_BIST_SEG_CHAIN: begin
                                phase_next = PH_TAIL;
                                count_next = CHAIN_TAIL_LAST;
                                check_zone_next = 1'b0;
                            end
                            `CPO_BIST_SEG_LOAD: begin
                                phase_next = PH_CAPTURE;
                                part_next = CAP_SETTLE_LOW;
                                count_next = {2'd0, settle_last_reg};
                                gen_clear_next = det_reg;
                            end
                            default: begin
                                phase_next = PH_COMPARE;
                            end
                        endcase
                    end else begin
                        // Open the chain check once one length and the pipeline have passed
                        if ((segment_reg == `CPO_BIST_SEG_CHAIN) && (step_count_reg == shift_last_reg)) begin
                            check_zone_next = 1'b1;
                        end
                        step_count_next = step_count_reg + 1'b1;
                        step_first = 1'b1;
                    end
                end else if (wait_reg || (gate_count_reg == {GATE_W{1'b0}})) begin
                    final_try = 1'b1;
                end else begin
                    gate_count_next = gate_count_reg - 1'b1;
                end
            end

            PH_TAIL: begin
                if (count_reg != {COUNT_W{1'b0}}) begin
                    count_next = count_reg - 1'b1;
                end else if (chain_fail || chain_only_reg) begin
                    phase_next = PH_EXIT;
                    count_next = EXIT_LAST;
                    run_done_next = 1'b1;
                end else begin
                    phase_next   = PH_STEP;
                    segment_next = `CPO_BIST_SEG_LOAD;
                    step_first   = 1'b1;
                end
            end

            PH_CAPTURE: begin
                if (count_reg != {COUNT_W{1'b0}}) begin
                    count_next = count_reg - 1'b1;
                end else begin
                    case (part_reg)
                        CAP_SETTLE_LOW: begin
                            part_next  = CAP_PULSE;
                            count_next = {4'd0, pulse_last_reg};
                        end
                        CAP_PULSE: begin
                            part_next  = CAP_SETTLE_HIGH;
                            count_next = {2'd0, settle_last_reg};
                        end
                        default: begin
                            // Feed the signature from the second load on
                            phase_next = PH_STEP;
                            segment_next = (patterns_done_reg == act_patterns) ?
                                `CPO_BIST_SEG_UNLOAD : `CPO_BIST_SEG_LOAD;
                            misr_en_next = 1'b1;
                            step_first = 1'b1;
                        end
                    endcase
                end
            end

            // End the run in the compare cycle itself
            // An abort written in the compare cycle reaches the sequencer one cycle later, and it
            // must still find the run open, because the end causes win over the compare.
            PH_COMPARE: begin
                phase_next = PH_EXIT;
                count_next = EXIT_LAST;
                run_done_next = 1'b1;
            end

            PH_EXIT: begin
                if (count_reg == {COUNT_W{1'b0}}) begin
                    phase_next = PH_IDLE;
                end else begin
                    count_next = count_reg - 1'b1;
                end
            end

            default: begin
                phase_next = PH_IDLE;
            end
        endcase

        // Start a segment at its first step
        if (step_first && (phase_reg != PH_STEP)) begin
            step_count_next = {STEP_W{1'b0}};
            init_count_next = {`CPO_BIST_INIT_W{1'b0}};
            in_init_next = (segment_next == `CPO_BIST_SEG_LOAD) && has_init_reg;
            check_zone_next = 1'b0;
            case (segment_next)
                `CPO_BIST_SEG_CHAIN: begin
                    step_last_next = chain_last_reg;
                    src_sel_next   = SRC_CHAIN;
                end
                `CPO_BIST_SEG_LOAD: begin
                    step_last_next = shift_last_reg;
                    src_sel_next   = SRC_GEN;
                end
                default: begin
                    step_last_next = shift_last_reg;
                    src_sel_next   = SRC_ZERO;
                end
            endcase
        end

        // Open a step with its gated cycles
        if (step_first && !divider_one_reg) begin
            gate_count_next = gate_last_reg;
        end

        // Leave for the exit from any test phase
        if (exit_now) begin
            phase_next = PH_EXIT;
            count_next = EXIT_LAST;
            step_first = 1'b0;
            final_try = 1'b0;
            check_zone_next = 1'b0;
        end
    end

    // Plan the cycles of a step. The last cycle of a step waits until its channel bits are ready.
    always @* begin
        strobe_next = 1'b0;
        init_step_next = 1'b0;
        take_next = 1'b0;
        wait_next = 1'b0;
        needs_data = det_reg && (segment_next == `CPO_BIST_SEG_LOAD);
        if ((step_first && divider_one_reg) || final_try) begin
            if (!needs_data || stream_ready) begin
                strobe_next = !in_init_next;
                init_step_next = in_init_next;
                take_next = needs_data;
            end else begin
                wait_next = 1'b1;
            end
        end
    end

    // Decode the test port for the next cycle
    always @* begin
        test_mode_next = (phase_next != PH_IDLE) && (phase_next != PH_EXIT);
        scan_en_next = test_mode_next;
        clk_en_next = !test_mode_next || strobe_next;
        core_reset_next = (phase_next == PH_EXIT) && (count_next != {COUNT_W{1'b0}});
        if ((phase_next == PH_CAPTURE) && (part_next != CAP_SETTLE_HIGH)) begin
            scan_en_next = 1'b0;
            clk_en_next  = (part_next == CAP_PULSE);
        end
    end

    // Name the step shown in the status
    always @* begin
        case (phase_next)
            PH_ENTER: step_next = `CPO_BIST_ST_ENTER;
            PH_STEP: begin
                case (segment_next)
                    `CPO_BIST_SEG_CHAIN: step_next = `CPO_BIST_ST_CHAIN;
                    `CPO_BIST_SEG_LOAD: step_next = `CPO_BIST_ST_LOAD;
                    default: step_next = `CPO_BIST_ST_UNLOAD;
                endcase
            end
            PH_TAIL: step_next = `CPO_BIST_ST_CHAIN;
            PH_CAPTURE: step_next = `CPO_BIST_ST_CAPTURE;
            PH_COMPARE: step_next = `CPO_BIST_ST_COMPARE;
            PH_EXIT: step_next = `CPO_BIST_ST_EXIT;
            default: step_next = `CPO_BIST_ST_IDLE;
        endcase
    end

    // Advance the waveform
    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= PH_IDLE;
            part_reg <= CAP_SETTLE_LOW;
            segment_reg <= `CPO_BIST_SEG_LOAD;
            count_reg <= {COUNT_W{1'b0}};
            gate_count_reg <= {GATE_W{1'b0}};
            step_count_reg <= {STEP_W{1'b0}};
            step_last_reg <= {STEP_W{1'b0}};
            init_count_reg <= {`CPO_BIST_INIT_W{1'b0}};
            in_init_reg <= 1'b0;
            check_zone_reg <= 1'b0;
            strobe_reg <= 1'b0;
            init_step_reg <= 1'b0;
            take_reg <= 1'b0;
            wait_reg <= 1'b0;
            src_sel_reg <= SRC_GEN;
            gen_seed_reg <= 1'b0;
            gen_clear_reg <= 1'b0;
            test_start_reg <= 1'b0;
            misr_clear_reg <= 1'b0;
            misr_en_reg <= 1'b0;
            run_done_reg <= 1'b0;
            exit_done_reg <= 1'b0;
            step_reg <= `CPO_BIST_ST_IDLE;
        end else begin
            phase_reg <= phase_next;
            part_reg <= part_next;
            segment_reg <= segment_next;
            count_reg <= count_next;
            gate_count_reg <= gate_count_next;
            step_count_reg <= step_count_next;
            step_last_reg <= step_last_next;
            init_count_reg <= init_count_next;
            in_init_reg <= in_init_next;
            check_zone_reg <= check_zone_next;
            strobe_reg <= strobe_next;
            init_step_reg <= init_step_next;
            take_reg <= take_next;
            wait_reg <= wait_next;
            src_sel_reg <= src_sel_next;
            gen_seed_reg <= gen_seed_next;
            gen_clear_reg <= gen_clear_next;
            test_start_reg <= cmd_start;
            misr_clear_reg <= misr_clear_next;
            misr_en_reg <= misr_en_next;
            run_done_reg <= run_done_next;
            exit_done_reg <= (phase_next == PH_EXIT) && (count_next == {COUNT_W{1'b0}});
            step_reg <= step_next;
        end
    end

    // Count the captures at the end of each last pulse
    always @(posedge clk) begin
        if (!rst_n) begin
            patterns_done_reg <= {`CPO_BIST_PATTERNS_W{1'b0}};
        end else if (cmd_start) begin
            patterns_done_reg <= {`CPO_BIST_PATTERNS_W{1'b0}};
        end else if (pulse_last) begin
            patterns_done_reg <= patterns_done_reg + 1'b1;
        end
    end

    assign strobe = strobe_reg;
    assign init_step = init_step_reg;
    assign take = take_reg;
    assign src_sel = src_sel_reg;
    assign gen_seed = gen_seed_reg;
    assign gen_clear = gen_clear_reg;
    assign inject_en = det_reg;
    assign test_start = test_start_reg;
    assign misr_clear = misr_clear_reg;
    assign misr_en = misr_en_reg;
    assign chain_check = check_zone_reg;
    assign patterns_done = patterns_done_reg;
    assign run_done = run_done_reg;
    assign exit_done = exit_done_reg;
    assign step_wait = wait_reg;
    assign occ_step = step_reg;

endmodule
