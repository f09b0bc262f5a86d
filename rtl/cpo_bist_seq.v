// Logic BIST test sequencer

`include "cpo_bist_defs.vh"

module cpo_bist_seq (
    input wire clk,
    input wire rst_n,

    // Commands
    input wire cmd_start,
    input wire cmd_abort,

    // Active settings
    input wire [`CPO_BIST_CORE_W-1:0] act_core,
    input wire [`CPO_BIST_MODE_W-1:0] act_mode,
    input wire [`CPO_BIST_STATE_W-1:0] act_expect,
    input wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_offline,
    input wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch,

    // Offline handshake
    output wire [`CPO_BIST_CORES-1:0] offline_req,
    input  wire [`CPO_BIST_CORES-1:0] offline_ack,
    input  wire [`CPO_BIST_CORES-1:0] offline_deny,

    // Test waveform
    output wire run_start,
    output wire run_exit,
    input wire run_done,
    input wire exit_done,
    input wire step_wait,
    input wire [`CPO_BIST_STEP_ID_W-1:0] occ_step,

    // Pattern fetch
    output wire fetch_start,
    output wire fetch_stop,
    input  wire fetch_error,
    input  wire fetch_idle,

    // Response
    input wire [`CPO_BIST_STATE_W-1:0] signature,
    input wire chain_fail,

    // Status
    output wire seq_idle,
    output wire seq_pending,
    output wire [`CPO_BIST_STEP_ID_W-1:0] seq_step,
    output wire test_done,
    output wire [`CPO_BIST_RES_W-1:0] test_result
);


    localparam CORES = `CPO_BIST_CORES;
    localparam TIMER_W = `CPO_BIST_TMO_LOG_MAX + 1;

    // Test steps of the sequencer
    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_OFFLINE = 3'd1;
    localparam [2:0] ST_ENTER = 3'd2;
    localparam [2:0] ST_RUN = 3'd3;
    localparam [2:0] ST_ONLINE = 3'd4;
    localparam [2:0] ST_DRAIN = 3'd5;
    localparam [2:0] ST_PENDING = 3'd6;
    localparam [2:0] ST_RELEASE = 3'd7;

    reg [2:0] state_reg;
    reg [2:0] state_next;
    reg [`CPO_BIST_CORE_W-1:0] core_reg;
    reg [CORES-1:0] req_reg;
    reg [CORES-1:0] req_next;
    reg det_reg;
    reg chain_only_reg;
    reg abort_reg;
    reg abort_next;

    // Result
    reg fixed_reg;
    reg fixed_next;
    reg [`CPO_BIST_RES_W-1:0] result_reg;
    reg [`CPO_BIST_RES_W-1:0] result_next;
    reg test_done_reg;
    reg test_done_next;

    // Timeouts
    reg [TIMER_W-1:0] timer_reg;
    reg [TIMER_W-1:0] timer_next;
    reg [TIMER_W-1:0] offline_mask_reg;
    reg [TIMER_W-1:0] fetch_mask_reg;

    // Fetch end causes
    reg fetch_error_reg;
    reg fetch_expired_reg;

    // Waveform and fetch commands
    reg run_start_reg;
    reg run_start_next;
    reg run_exit_reg;
    reg run_exit_next;
    reg fetch_start_reg;
    reg fetch_start_next;
    reg fetch_stop_reg;
    reg fetch_stop_next;
    reg fetch_on_reg;
    reg fetch_on_next;

    reg [`CPO_BIST_STEP_ID_W-1:0] step_shown;
    reg [`CPO_BIST_RES_W-1:0] end_result;
    reg end_now;

    wire ack_seen;
    wire deny_seen;
    wire answer_low;
    wire offline_expired;
    wire wait_expired;
    wire fetch_expired;
    wire signature_match;
    wire [TIMER_W-1:0] mask_one;

    assign ack_seen = offline_ack[core_reg];
    assign deny_seen = offline_deny[core_reg];
    assign answer_low = !ack_seen && !deny_seen;
    assign offline_expired = |(timer_reg & offline_mask_reg);
    assign wait_expired = |(timer_reg & fetch_mask_reg);
    assign fetch_expired = fetch_expired_reg;
    assign signature_match = (signature == act_expect);
    assign mask_one = {{(TIMER_W - 1) {1'b0}}, 1'b1};

    // Take the core and the timeout limits when a test starts
    always @(posedge clk) begin
        if (!rst_n) begin
            core_reg <= {`CPO_BIST_CORE_W{1'b0}};
            det_reg <= 1'b0;
            chain_only_reg <= 1'b0;
            offline_mask_reg <= {TIMER_W{1'b0}};
            fetch_mask_reg <= {TIMER_W{1'b0}};
        end else if (cmd_start) begin
            core_reg <= act_core;
            det_reg <= (act_mode == `CPO_BIST_MODE_DET);
            chain_only_reg <= (act_mode == `CPO_BIST_MODE_CHAIN);
            offline_mask_reg <= mask_one << act_tmo_offline;
            fetch_mask_reg <= mask_one << act_tmo_fetch;
        end
    end

    // Hold the fetch causes for one cycle
    // The abort arrives one cycle after its write, so the error response and the timeout are
    // delayed to match. An abort written in the cycle before either then wins over it.
    always @(posedge clk) begin
        if (!rst_n) begin
            fetch_error_reg   <= 1'b0;
            fetch_expired_reg <= 1'b0;
        end else begin
            fetch_error_reg   <= fetch_on_reg && fetch_error;
            fetch_expired_reg <= fetch_on_reg && wait_expired;
        end
    end

    // Pick the cause that fixes the result of a running test
    always @* begin
        end_now = 1'b1;
        end_result = `CPO_BIST_RES_NONE;
        if (fetch_error_reg) begin
            end_result = `CPO_BIST_RES_FETCH_ERROR;
        end else if (fetch_expired) begin
            end_result = `CPO_BIST_RES_FETCH_TMO;
        end else if (cmd_abort) begin
            end_result = `CPO_BIST_RES_ABORTED;
        end else if (run_done) begin
            if (chain_fail) begin
                end_result = `CPO_BIST_RES_CHAIN_FAIL;
            end else if (chain_only_reg || signature_match) begin
                end_result = `CPO_BIST_RES_PASS;
            end else begin
                end_result = `CPO_BIST_RES_SIG_FAIL;
            end
        end else begin
            end_now = 1'b0;
        end
    end

    // Step through the test
    always @* begin
        state_next = state_reg;
        req_next = req_reg;
        abort_next = abort_reg;
        fixed_next = fixed_reg;
        result_next = result_reg;
        test_done_next = 1'b0;
        timer_next = timer_reg;
        run_start_next = 1'b0;
        run_exit_next = 1'b0;
        fetch_start_next = 1'b0;
        fetch_stop_next = 1'b0;
        fetch_on_next = fetch_on_reg;

        case (state_reg)
            ST_IDLE: begin
                if (cmd_start) begin
                    state_next = ST_OFFLINE;
                    req_next[act_core] = 1'b1;
                    abort_next = 1'b0;
                    fixed_next = 1'b0;
                    timer_next = {TIMER_W{1'b0}};
                end
            end

            ST_OFFLINE: begin
                timer_next = timer_reg + 1'b1;
                if (offline_expired) begin
                    // Keep the request up until the late answer comes
                    state_next = ST_PENDING;
                    result_next = `CPO_BIST_RES_OFFLINE_TMO;
                    fixed_next = 1'b1;
                    test_done_next = 1'b1;
                end else if (deny_seen || (ack_seen && (abort_reg || cmd_abort))) begin
                    state_next = ST_ONLINE;
                    req_next = {CORES{1'b0}};
                    result_next = (abort_reg || cmd_abort) ?
                        `CPO_BIST_RES_ABORTED : `CPO_BIST_RES_DENIED;
                    fixed_next = 1'b1;
                end else if (ack_seen) begin
                    state_next = ST_ENTER;
                    run_start_next = 1'b1;
                    timer_next = {TIMER_W{1'b0}};
                end else if (cmd_abort) begin
                    abort_next = 1'b1;
                end
            end

            ST_ENTER, ST_RUN: begin
                // Count only cycles in which a due step waits for its channel bits
                timer_next = step_wait ? timer_reg + 1'b1 : {TIMER_W{1'b0}};
                if (state_reg == ST_ENTER) begin
                    state_next = ST_RUN;
                    if (det_reg && !end_now) begin
                        fetch_start_next = 1'b1;
                        fetch_on_next = 1'b1;
                    end
                end
                if (!fixed_reg && end_now) begin
                    result_next = end_result;
                    fixed_next = 1'b1;
                    run_exit_next = !run_done;
                    fetch_stop_next = fetch_on_reg;
                    fetch_on_next = 1'b0;
                end
                if (exit_done) begin
                    state_next = ST_ONLINE;
                    req_next   = {CORES{1'b0}};
                end
            end

            ST_ONLINE: begin
                if (answer_low) begin
                    state_next = fetch_idle ? ST_IDLE : ST_DRAIN;
                    test_done_next = fetch_idle;
                end
            end

            ST_DRAIN: begin
                if (fetch_idle) begin
                    state_next = ST_IDLE;
                    test_done_next = 1'b1;
                end
            end

            ST_PENDING: begin
                if (ack_seen || deny_seen) begin
                    state_next = ST_RELEASE;
                    req_next   = {CORES{1'b0}};
                end
            end

            default: begin
                if (answer_low) begin
                    state_next = ST_IDLE;
                end
            end
        endcase
    end

    // Show the step, taking it from the waveform while the core is in test
    always @* begin
        case (state_reg)
            ST_OFFLINE: step_shown = `CPO_BIST_ST_OFFLINE;
            ST_ENTER: step_shown = `CPO_BIST_ST_ENTER;
            ST_RUN: step_shown = occ_step;
            ST_ONLINE: step_shown = `CPO_BIST_ST_ONLINE;
            ST_DRAIN: step_shown = `CPO_BIST_ST_DRAIN;
            default: step_shown = `CPO_BIST_ST_IDLE;
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
            req_reg <= {CORES{1'b0}};
            abort_reg <= 1'b0;
            fixed_reg <= 1'b0;
            result_reg <= `CPO_BIST_RES_NONE;
            test_done_reg <= 1'b0;
            timer_reg <= {TIMER_W{1'b0}};
            run_start_reg <= 1'b0;
            run_exit_reg <= 1'b0;
            fetch_start_reg <= 1'b0;
            fetch_stop_reg <= 1'b0;
            fetch_on_reg <= 1'b0;
        end else begin
            state_reg <= state_next;
            req_reg <= req_next;
            abort_reg <= abort_next;
            fixed_reg <= fixed_next;
            result_reg <= result_next;
            test_done_reg <= test_done_next;
            timer_reg <= timer_next;
            run_start_reg <= run_start_next;
            run_exit_reg <= run_exit_next;
            fetch_start_reg <= fetch_start_next;
            fetch_stop_reg <= fetch_stop_next;
            fetch_on_reg <= fetch_on_next;
        end
    end

    assign offline_req = req_reg;
    assign run_start = run_start_reg;
    assign run_exit = run_exit_reg;
    assign fetch_start = fetch_start_reg;
    assign fetch_stop = fetch_stop_reg;
    assign seq_idle = (state_reg == ST_IDLE);
    assign seq_pending = (state_reg == ST_PENDING) || (state_reg == ST_RELEASE);
    assign seq_step = step_shown;
    assign test_done = test_done_reg;
    assign test_result = result_reg;

endmodule
