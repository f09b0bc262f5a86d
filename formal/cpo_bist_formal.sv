// Logic BIST controller proofs

`include "cpo_bist_defs.vh"

module cpo_bist_formal #(
    parameter bit CHECK_HANDSHAKE = 1'b1,
    parameter bit CHECK_EXIT = 1'b1,
    parameter bit CHECK_CLAMP = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b0,
    parameter bit COVER = 1'b0,
    parameter bit SMALL_SETTINGS = 1'b0,
    parameter int ANSWER_MAX = 4,
    parameter int READ_MAX = 4,
    parameter int PATTERNS_MAX = 2,
    parameter int DIVIDER_MAX = 2,
    parameter int SETTLE_MAX = 3,
    parameter int INIT_MAX = 2,
    parameter int LENGTH = 16,
    parameter int FETCH_TMO_LOG = 8,
    parameter int BUSY_MAX = 10786
) (
    input logic clk,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`CPO_BIST_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    input logic [`CPO_BIST_CORES-1:0] offline_ack,
    input logic [`CPO_BIST_CORES-1:0] offline_deny,
    input logic m_axi_arready,
    input logic [`CPO_BIST_ID_W-1:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid
);

    localparam int CORES = `CPO_BIST_CORES;
    localparam int CHAINS = `CPO_BIST_CHAINS;
    localparam int BUSY_W = $clog2(BUSY_MAX + 2);

    // Steps of the sequencer and phases of the waveform unit, as they encode them
    localparam logic [2:0] SEQ_IDLE = 3'd0;
    localparam logic [2:0] SEQ_OFFLINE = 3'd1;
    localparam logic [2:0] SEQ_ENTER = 3'd2;
    localparam logic [2:0] SEQ_RUN = 3'd3;
    localparam logic [2:0] SEQ_ONLINE = 3'd4;
    localparam logic [2:0] SEQ_DRAIN = 3'd5;
    localparam logic [2:0] SEQ_PENDING = 3'd6;
    localparam logic [2:0] SEQ_RELEASE = 3'd7;
    localparam logic [2:0] PHASE_IDLE = 3'd0;
    localparam logic [2:0] PHASE_ENTER = 3'd1;
    localparam logic [2:0] PHASE_STEP = 3'd2;
    localparam logic [2:0] PHASE_TAIL = 3'd3;
    localparam logic [2:0] PHASE_CAPTURE = 3'd4;
    localparam logic [2:0] PHASE_COMPARE = 3'd5;
    localparam logic [2:0] PHASE_EXIT = 3'd6;
    localparam logic [1:0] PART_SETTLE_LOW = 2'd0;
    localparam logic [1:0] PART_PULSE = 2'd1;
    localparam logic [1:0] PART_SETTLE_HIGH = 2'd2;
    localparam logic [1:0] FETCH_IDLE = 2'd0;
    localparam logic [1:0] MODE_RESERVED = 2'd3;

    logic rst_n;
    wire [CORES-1:0] core_test_mode;
    wire [CORES-1:0] core_scan_en;
    wire [CORES-1:0] core_clk_en;
    wire [CORES*CHAINS-1:0] core_scan_in;
    wire [CORES-1:0] core_reset;
    wire [CORES-1:0] offline_req;
    wire [`CPO_BIST_ID_W-1:0] m_axi_arid;
    wire [`CPO_BIST_ADDR_W-1:0] m_axi_araddr;
    wire [`CPO_BIST_LEN_W-1:0] m_axi_arlen;
    wire [2:0] m_axi_arsize;
    wire [1:0] m_axi_arburst;
    wire m_axi_arlock;
    wire [3:0] m_axi_arcache;
    wire [2:0] m_axi_arprot;
    wire m_axi_arvalid;
    wire m_axi_rready;
    wire s_apb_pready;
    wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_prdata;
    wire s_apb_pslverr;
    wire irq_o;
    wire [1:0] fault_o;

    // Tie scan-out and read data to zero, because no property depends on data
    cpo_bist_top dut (
        .clk(clk),
        .rst_n(rst_n),
        .core_test_mode(core_test_mode),
        .core_scan_en(core_scan_en),
        .core_clk_en(core_clk_en),
        .core_scan_in(core_scan_in),
        .core_scan_out({(CORES * CHAINS) {1'b0}}),
        .core_reset(core_reset),
        .offline_req(offline_req),
        .offline_ack(offline_ack),
        .offline_deny(offline_deny),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock(m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot(m_axi_arprot),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata({`CPO_BIST_DATA_W{1'b0}}),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready),
        .s_apb_psel(s_apb_psel),
        .s_apb_penable(s_apb_penable),
        .s_apb_pwrite(s_apb_pwrite),
        .s_apb_paddr(s_apb_paddr),
        .s_apb_pwdata(s_apb_pwdata),
        .s_apb_pstrb(s_apb_pstrb),
        .s_apb_pprot(s_apb_pprot),
        .s_apb_pready(s_apb_pready),
        .s_apb_prdata(s_apb_prdata),
        .s_apb_pslverr(s_apb_pslverr),
        .irq_o(irq_o),
        .fault_o(fault_o)
    );

    // Hold reset in the first cycle only
    logic started = 1'b0;
    logic settled = 1'b0;

    always @(posedge clk) begin
        started <= 1'b1;
        settled <= started;
    end

    assign rst_n = started;

    // Keep the last cycle's inputs and outputs
    logic psel_q;
    logic penable_q;
    logic pwrite_q;
    logic [`CPO_BIST_APB_ADDR_W-1:0] paddr_q;
    logic [`CPO_BIST_APB_DATA_W-1:0] pwdata_q;
    logic [`CPO_BIST_APB_DATA_W/8-1:0] pstrb_q;
    logic pready_q;
    logic [CORES-1:0] req_q;
    logic [CORES-1:0] ack_q;
    logic [CORES-1:0] deny_q;

    always @(posedge clk) begin
        psel_q <= s_apb_psel;
        penable_q <= s_apb_penable;
        pwrite_q <= s_apb_pwrite;
        paddr_q <= s_apb_paddr;
        pwdata_q <= s_apb_pwdata;
        pstrb_q <= s_apb_pstrb;
        pready_q <= s_apb_pready;
        req_q <= offline_req;
        ack_q <= offline_ack;
        deny_q <= offline_deny;
    end

    // Follow the APB requester rules
    always @(*) begin
        if (!started) assume (!s_apb_psel);
        if (!s_apb_psel) assume (!s_apb_penable);
        if (s_apb_penable) assume (started && psel_q && !(penable_q && pready_q));
        if (started && psel_q && !(penable_q && pready_q)) begin
            assume (s_apb_psel && s_apb_penable);
            assume (s_apb_pwrite == pwrite_q);
            assume (s_apb_paddr == paddr_q);
            assume (s_apb_pwdata == pwdata_q);
            assume (s_apb_pstrb == pstrb_q);
        end
        if (started && psel_q && penable_q && pready_q) assume (!s_apb_penable);
    end

    // Limit the settings for the progress bound
    always @(*) begin
        if (SMALL_SETTINGS && s_apb_psel && s_apb_pwrite) begin
            case (s_apb_paddr)
                `CPO_BIST_REG_LENGTH: assume (s_apb_pwdata == LENGTH);
                `CPO_BIST_REG_PATTERNS: assume (s_apb_pwdata <= PATTERNS_MAX);
                `CPO_BIST_REG_INIT: assume (s_apb_pwdata <= INIT_MAX);
                `CPO_BIST_REG_CAPTURE: begin
                    assume (s_apb_pwdata[20:16] <= DIVIDER_MAX);
                    assume (s_apb_pwdata[11:8] <= SETTLE_MAX);
                end
                `CPO_BIST_REG_CTRL:
                if (s_apb_pwdata[0]) assume (dut.u_regs.tmo_fetch_written_reg == FETCH_TMO_LOG);
                default: begin
                end
            endcase
        end
    end

    // Answer the offline requests as Chirripo-DCLS does
    // Answers rise only while the request is high and fall only after it fell, as a
    // registered responder would, and never both at once.
    for (genvar core = 0; core < CORES; core++) begin : g_env
        logic [$clog2(ANSWER_MAX + 2)-1:0] answer_wait;

        always @(*) begin
            assume (!(offline_ack[core] && offline_deny[core]));
            if (!settled) assume (!offline_ack[core] && !offline_deny[core]);
            if (started && offline_ack[core] && !ack_q[core]) assume (req_q[core]);
            if (started && offline_deny[core] && !deny_q[core]) assume (req_q[core]);
            if (started && !offline_ack[core] && ack_q[core]) assume (!req_q[core]);
            if (started && !offline_deny[core] && deny_q[core]) assume (!req_q[core]);
        end

        // Answer and release within ANSWER_MAX cycles
        wire owed = (offline_req[core] && !offline_ack[core] && !offline_deny[core]) ||
            (!offline_req[core] && (offline_ack[core] || offline_deny[core]));

        always @(posedge clk) begin
            if (!started || !owed) answer_wait <= '0;
            else answer_wait <= answer_wait + 1'b1;
        end

        always @(*) begin
            if (CHECK_PROGRESS && owed) assume (answer_wait < ANSWER_MAX);
        end
    end

    // Return read beats only while they are owed
    localparam int OWED_W = 7;
    logic [OWED_W-1:0] beats_owed;
    logic [$clog2(READ_MAX + 2)-1:0] read_wait;
    logic [$clog2(READ_MAX + 2)-1:0] ar_wait;
    wire ar_fire = m_axi_arvalid && m_axi_arready;
    wire r_fire = m_axi_rvalid && m_axi_rready;

    always @(posedge clk) begin
        if (!started) begin
            beats_owed <= '0;
            read_wait <= '0;
            ar_wait <= '0;
        end else begin
            beats_owed <= beats_owed + (ar_fire ? OWED_W'(m_axi_arlen) + 1'b1 : '0) -
                OWED_W'(r_fire);
            read_wait <= ((beats_owed != '0) && !r_fire) ? read_wait + 1'b1 : '0;
            ar_wait <= (m_axi_arvalid && !m_axi_arready) ? ar_wait + 1'b1 : '0;
        end
    end

    always @(*) begin
        if (m_axi_rvalid) assume (beats_owed != '0);
        if (CHECK_PROGRESS) begin
            assume (read_wait < READ_MAX);
            assume (ar_wait < READ_MAX);
        end
    end

    // Check the handshake order of each core
    for (genvar core = 0; core < CORES; core++) begin : g_handshake
        logic answered;

        always @(posedge clk) begin
            if (!started || !offline_req[core]) answered <= 1'b0;
            else if (offline_ack[core] || offline_deny[core]) answered <= 1'b1;
        end

        always @(*) begin
            if (CHECK_HANDSHAKE && settled) begin
                if (req_q[core] && !offline_req[core]) assert (answered);
                if (!req_q[core] && offline_req[core]) assert (!ack_q[core] && !deny_q[core]);
            end
        end
    end

    // Check the exit reset of a core that entered test mode
    localparam int RESET_CYCLES = `CPO_BIST_RESET_CYCLES;

    for (genvar core = 0; core < CORES; core++) begin : g_exit
        logic entered;
        logic reset_done;
        logic [5:0] reset_run;

        wire reset_cycle = core_reset[core] && core_clk_en[core] && !core_test_mode[core] &&
            !core_scan_en[core];

        always @(posedge clk) begin
            if (!started || !offline_req[core]) begin
                entered <= 1'b0;
                reset_done <= 1'b0;
                reset_run <= '0;
            end else if (core_test_mode[core]) begin
                entered <= 1'b1;
                reset_done <= 1'b0;
                reset_run <= '0;
            end else if (reset_cycle) begin
                reset_run <= (reset_run > RESET_CYCLES) ? reset_run : reset_run + 1'b1;
            end else begin
                reset_done <= reset_done || (reset_run == RESET_CYCLES);
                reset_run  <= '0;
            end
        end

        always @(*) begin
            if (CHECK_EXIT && settled) begin
                if (req_q[core] && !offline_req[core] && entered) begin
                    assert (reset_done);
                    assert (!core_reset[core]);
                end
                if (core_reset[core]) assert (reset_cycle);
                if (reset_cycle) assert (reset_run < RESET_CYCLES);

                // Tie the run to the waveform unit's exit count
                if (core_reset[core]) begin
                    assert (dut.act_core == core);
                    assert (dut.u_occ.phase_reg == PHASE_EXIT);
                    assert (reset_run == RESET_CYCLES - dut.u_occ.count_reg);
                end
                if (entered && offline_req[core] && (dut.u_occ.phase_reg == PHASE_IDLE))
                    assert (reset_done);
            end
        end
    end

    // Check the functional values outside a core's own test
    for (genvar core = 0; core < CORES; core++) begin : g_clamp
        wire in_test = offline_req[core] && offline_ack[core];
        wire [CHAINS-1:0] scan_in = core_scan_in[core*CHAINS+:CHAINS];

        always @(*) begin
            if (CHECK_CLAMP && started) begin
                if (!in_test) begin
                    assert (!core_test_mode[core]);
                    assert (!core_scan_en[core]);
                    assert (core_clk_en[core]);
                    assert (scan_in == '0);
                    assert (!core_reset[core]);
                end
                if (!core_clk_en[core]) assert (core_test_mode[core]);
            end
        end
    end

    // Count the busy cycles of one test
    wire busy = dut.u_regs.busy_reg;
    logic [BUSY_W-1:0] busy_count;

    always @(posedge clk) begin
        if (!started || !busy) busy_count <= '0;
        else if (busy_count <= BUSY_MAX) busy_count <= busy_count + 1'b1;
    end

    // Take the settings in force, as the bound formula uses them
    localparam int VALUE_W = 20;
    localparam int WAIT_MAX = (1 << FETCH_TMO_LOG) + 3;
    localparam int DRAIN_MAX = 33 * READ_MAX;
    localparam int POST = ANSWER_MAX + 3 + DRAIN_MAX;
    localparam int EXIT_TAIL = 1 + RESET_CYCLES + 1 + POST;

    wire det = (dut.act_mode == `CPO_BIST_MODE_DET);
    wire chain_first = (dut.act_mode == `CPO_BIST_MODE_CHAIN) || dut.act_chain_first;
    wire divider_two = (dut.act_divider == 5'd2);
    wire [VALUE_W-1:0] settle = VALUE_W'(dut.act_settle);
    wire [VALUE_W-1:0] pulses = VALUE_W'(dut.act_pulses);
    wire [VALUE_W-1:0] init_steps = det ? VALUE_W'(dut.act_init) : '0;
    wire [VALUE_W-1:0] shift_steps = VALUE_W'(dut.act_length) + 2;
    wire [VALUE_W-1:0] chain_steps = (VALUE_W'(dut.act_length) << 1) + 2;
    wire [VALUE_W-1:0] load_steps = init_steps + shift_steps;

    // Add up each part of a test, with the divider at most 2
    wire [VALUE_W-1:0] load_time = (det ? load_steps * VALUE_W'(WAIT_MAX + 1) : '0) +
        (divider_two ? load_steps << 1 : load_steps);
    wire [VALUE_W-1:0] capture_time = (settle << 1) + pulses;
    wire [VALUE_W-1:0] unload_time = divider_two ? shift_steps << 1 : shift_steps;
    wire [VALUE_W-1:0] chain_time = chain_first ?
        (divider_two ? chain_steps << 1 : chain_steps) + 3 : '0;
    wire [VALUE_W-1:0] pattern_time = load_time + capture_time;

    // Time the rest of a test from the start of a load, with none, this or the next pattern done
    wire [VALUE_W-1:0] patterns_done = VALUE_W'(dut.u_occ.patterns_done_reg);
    wire [VALUE_W-1:0] left_all = VALUE_W'(dut.act_patterns);
    wire [VALUE_W-1:0] left_now = VALUE_W'(dut.act_patterns) - patterns_done;
    wire [VALUE_W-1:0] left_next = left_now - 1;
    wire [VALUE_W-1:0] end_time = unload_time + VALUE_W'(EXIT_TAIL);
    wire [VALUE_W-1:0] first_pattern = ((left_all == 2) ? pattern_time << 1 : pattern_time) +
        end_time;
    wire [VALUE_W-1:0] from_now = ((left_now == 2) ? pattern_time << 1 :
        (left_now == 1) ? pattern_time : '0) + end_time;
    wire [VALUE_W-1:0] from_next = ((left_next == 1) ? pattern_time : '0) + end_time;

    wire [VALUE_W-1:0] bound = VALUE_W'(ANSWER_MAX) + 3 + settle + chain_time + first_pattern;

    // Count the cycles left in the current shift step and the rest of its segment
    wire [2:0] phase = dut.u_occ.phase_reg;
    wire [2:0] segment = dut.u_occ.segment_reg;
    wire [1:0] part = dut.u_occ.part_reg;
    wire [VALUE_W-1:0] occ_count = VALUE_W'(dut.u_occ.count_reg);
    wire [VALUE_W-1:0] step_count = VALUE_W'(dut.u_occ.step_count_reg);
    wire [VALUE_W-1:0] init_count = VALUE_W'(dut.u_occ.init_count_reg);
    wire [VALUE_W-1:0] wait_time = VALUE_W'(dut.u_seq.timer_reg);
    wire step_final = dut.u_occ.strobe_reg || dut.u_occ.init_step_reg;
    wire can_wait = det && (segment == `CPO_BIST_SEG_LOAD);
    wire [VALUE_W-1:0] step_left = step_final ? 1 :
        dut.u_occ.wait_reg ? 2 + VALUE_W'(WAIT_MAX) - wait_time :
        VALUE_W'(dut.u_occ.gate_count_reg) + 2 + (can_wait ? VALUE_W'(WAIT_MAX + 1) : '0);
    wire [VALUE_W-1:0] later_steps =
        (segment == `CPO_BIST_SEG_CHAIN) ? chain_steps - 1 - step_count :
        dut.u_occ.in_init_reg ? init_steps - 1 - init_count + shift_steps :
        shift_steps - 1 - step_count;
    wire [VALUE_W-1:0] later_time = divider_two && !can_wait ? later_steps << 1 :
        can_wait ? later_steps * VALUE_W'(WAIT_MAX + 1) +
        (divider_two ? later_steps << 1 : later_steps) :
        later_steps;
    wire [VALUE_W-1:0] after_segment =
        (segment == `CPO_BIST_SEG_CHAIN) ? 3 + first_pattern :
        (segment == `CPO_BIST_SEG_LOAD) ? capture_time + from_next :
        VALUE_W'(EXIT_TAIL);

    // Count the cycles left in the waveform unit's phase and after it
    wire [2:0] seq_step = dut.u_seq.state_reg;
    logic [VALUE_W-1:0] run_left;

    always @(*) begin
        case (phase)
            PHASE_ENTER: run_left = occ_count + 1 + chain_time + first_pattern;
            PHASE_STEP: run_left = step_left + later_time + after_segment;
            PHASE_TAIL: run_left = occ_count + 1 + first_pattern;
            PHASE_CAPTURE: begin
                case (part)
                    PART_SETTLE_LOW: run_left = occ_count + 1 + pulses + settle + from_next;
                    PART_PULSE: run_left = occ_count + 1 + settle + from_next;
                    default: run_left = occ_count + 1 + from_now;
                endcase
            end
            PHASE_COMPARE: run_left = VALUE_W'(EXIT_TAIL);
            PHASE_EXIT: run_left = occ_count + 1 + VALUE_W'(POST);
            default: run_left = 1 + settle + chain_time + first_pattern;
        endcase
    end

    // Rank the state by the cycles left in the test, which fall by one or more every busy cycle
    wire [CORES-1:0] answer_owed;
    wire [CORES-1:0][VALUE_W-1:0] answer_waited;
    logic [VALUE_W-1:0] answer_left;
    logic [VALUE_W-1:0] drain_left;
    logic [VALUE_W-1:0] test_left;

    for (genvar core = 0; core < CORES; core++) begin : g_owed
        assign answer_owed[core]   = g_env[core].owed;
        assign answer_waited[core] = VALUE_W'(g_env[core].answer_wait);
    end

    always @(*) begin
        answer_left = '0;
        for (int core = 0; core < CORES; core++) begin
            if (dut.u_seq.core_reg == core && answer_owed[core])
                answer_left = VALUE_W'(ANSWER_MAX) - answer_waited[core];
        end
        drain_left = '0;
        if (beats_owed != '0)
            drain_left = VALUE_W'(beats_owed) * VALUE_W'(READ_MAX) - VALUE_W'(read_wait);
        if (m_axi_arvalid)
            drain_left = drain_left + VALUE_W'(READ_MAX) - VALUE_W'(ar_wait) +
                (VALUE_W'(m_axi_arlen) + 1) * VALUE_W'(READ_MAX);
        case (seq_step)
            SEQ_IDLE: test_left = dut.u_seq.test_done_reg ? 1 : VALUE_W'(ANSWER_MAX) + 2 + run_left;
            SEQ_OFFLINE: test_left = answer_left + 1 + 1 + settle + chain_time + first_pattern;
            SEQ_ENTER, SEQ_RUN: test_left = run_left;
            SEQ_ONLINE: test_left = answer_left + 1 + VALUE_W'(DRAIN_MAX) + 2;
            SEQ_DRAIN: test_left = drain_left + 2;
            default: test_left = 1;
        endcase
    end

    // Prove the helper invariants that make the ranking inductive
    wire [5:0] outstanding = dut.u_fetch.outstanding_reg;
    wire [5:0] reserved = dut.u_fetch.reserved_reg;
    wire [5:0] dropping = dut.u_fetch.drop_reg;
    wire [5:0] buffered = dut.u_fetch.level_reg;
    wire seq_running = (seq_step == SEQ_ENTER) || (seq_step == SEQ_RUN);
    wire [CORES-1:0] core_onehot = CORES'(1) << dut.u_seq.core_reg;
    wire settings_taken = busy && !dut.cmd_start;

    always @(*) begin
        if (CHECK_PROGRESS && settled) begin
            // Settings in their assumed ranges
            assert (dut.act_length == LENGTH);
            assert (dut.act_patterns >= 1 && dut.act_patterns <= PATTERNS_MAX);
            assert (dut.act_divider >= 1 && dut.act_divider <= DIVIDER_MAX);
            assert (dut.act_settle >= `CPO_BIST_SETTLE_MIN && dut.act_settle <= SETTLE_MAX);
            assert (dut.act_pulses >= 1 && dut.act_pulses <= 2);
            assert (dut.act_init <= INIT_MAX);
            assert (dut.act_mode != MODE_RESERVED);
            assert (dut.u_regs.length_written_reg == LENGTH);
            assert (dut.u_regs.patterns_written_reg >= 1);
            assert (dut.u_regs.patterns_written_reg <= PATTERNS_MAX);
            assert (dut.u_regs.divider_written_reg >= 1);
            assert (dut.u_regs.divider_written_reg <= DIVIDER_MAX);
            assert (dut.u_regs.settle_written_reg >= `CPO_BIST_SETTLE_MIN);
            assert (dut.u_regs.settle_written_reg <= SETTLE_MAX);
            assert (dut.u_regs.pulses_written_reg >= 1 && dut.u_regs.pulses_written_reg <= 2);
            assert (dut.u_regs.init_written_reg <= INIT_MAX);
            assert (dut.u_regs.mode_written_reg != MODE_RESERVED);
            if (busy) assert (dut.act_tmo_fetch == FETCH_TMO_LOG);
            assert (dut.act_tmo_offline >= `CPO_BIST_TMO_LOG_MIN);
            assert (dut.act_tmo_offline <= `CPO_BIST_TMO_LOG_MAX);
            assert (dut.u_regs.tmo_offline_written_reg >= `CPO_BIST_TMO_LOG_MIN);
            assert (dut.u_regs.tmo_offline_written_reg <= `CPO_BIST_TMO_LOG_MAX);

            // Copies of the settings in the sequencer and the waveform unit
            if (settings_taken) begin
                assert (dut.u_seq.core_reg == dut.act_core);
                assert (dut.u_seq.det_reg == det);
                assert (dut.u_seq.chain_only_reg == (dut.act_mode == `CPO_BIST_MODE_CHAIN));
                assert (dut.u_seq.fetch_mask_reg == (1 << FETCH_TMO_LOG));
                assert (dut.u_seq.offline_mask_reg == (1 << dut.act_tmo_offline));
                assert (dut.u_occ.det_reg == det);
                assert (dut.u_occ.chain_first_reg == chain_first);
                assert (dut.u_occ.chain_only_reg == (dut.act_mode == `CPO_BIST_MODE_CHAIN));
                assert (dut.u_occ.divider_one_reg == !divider_two);
                assert (dut.u_occ.has_init_reg == (det && (dut.act_init != 0)));
                assert (dut.u_occ.gate_last_reg == dut.act_divider[3:0] - 4'd2);
                assert (dut.u_occ.settle_last_reg == 4'(dut.act_settle - 1));
                assert (dut.u_occ.pulse_last_reg == 2'(dut.act_pulses - 1));
                assert (dut.u_occ.init_last_reg == 4'(dut.act_init - 1));
                assert (dut.u_occ.shift_last_reg == LENGTH + 1);
                assert (dut.u_occ.chain_last_reg == 2 * LENGTH + 1);
            end

            // Sequencer steps against busy, the request and the waveform unit
            if (busy && (seq_step == SEQ_IDLE)) assert (dut.cmd_start || dut.u_seq.test_done_reg);
            if (dut.cmd_start) assert (busy && (busy_count == 0) && (seq_step == SEQ_IDLE));
            if (dut.cmd_start) assert (!dut.u_seq.test_done_reg);
            if (busy && (seq_step >= SEQ_PENDING))
                assert (dut.u_seq.test_done_reg && (seq_step == SEQ_PENDING));
            if (dut.u_seq.test_done_reg) assert (busy);
            if ((seq_step == SEQ_OFFLINE) || seq_running) assert (offline_req == core_onehot);
            if (seq_running) assert (offline_ack == core_onehot);
            if ((seq_step == SEQ_ONLINE) || (seq_step == SEQ_DRAIN) || (seq_step == SEQ_IDLE))
                assert (offline_req == '0);
            assert (((offline_ack | offline_deny) & ~core_onehot) == '0);
            assert ((offline_req & ~core_onehot) == '0);
            if (seq_step == SEQ_PENDING) assert (offline_req == core_onehot);
            if (seq_step == SEQ_RELEASE) assert (offline_req == '0);
            if (seq_step == SEQ_IDLE) assert ((offline_ack == '0) && (offline_deny == '0));
            if (seq_step == SEQ_DRAIN)
                assert (!offline_ack[dut.u_seq.core_reg] && !offline_deny[dut.u_seq.core_reg]);
            if ((seq_step != SEQ_IDLE) && (seq_step < SEQ_PENDING)) assert (busy);
            if (seq_step == SEQ_ENTER) assert ((phase == PHASE_IDLE) && dut.u_seq.run_start_reg);
            if (seq_step == SEQ_RUN) assert (phase != PHASE_IDLE);
            if (!seq_running) assert (phase == PHASE_IDLE);
            if (phase == PHASE_IDLE)
                assert (!dut.u_occ.strobe_reg && !dut.u_occ.init_step_reg && !dut.u_occ.wait_reg);
            if (seq_step == SEQ_OFFLINE)
                assert (VALUE_W'(dut.u_seq.timer_reg) == answer_waited[dut.u_seq.core_reg]);
            if (seq_running && dut.u_seq.fixed_reg)
                assert (dut.u_seq.run_exit_reg || (phase == PHASE_COMPARE) ||
                    (phase == PHASE_EXIT));
            if (seq_running && (phase == PHASE_EXIT))
                assert (dut.u_seq.fixed_reg || dut.u_occ.run_done_reg);
            if (seq_running && dut.u_occ.wait_reg)
                assert (dut.u_seq.timer_reg <= (1 << FETCH_TMO_LOG) + 2);
            if ((seq_step == SEQ_RUN) && det && !dut.u_seq.fixed_reg)
                assert (dut.u_seq.fetch_on_reg);
            if (seq_running && (dut.u_seq.timer_reg > (1 << FETCH_TMO_LOG)))
                assert (dut.u_seq.fixed_reg || dut.u_seq.fetch_expired_reg);
            if ((phase == PHASE_STEP) && !dut.u_occ.wait_reg && !step_final)
                assert (dut.u_seq.timer_reg == 0);
            assert (dut.u_occ.exit_done_reg ==
                ((phase == PHASE_EXIT) && (dut.u_occ.count_reg == 0)));

            // Waveform unit positions
            assert (phase <= PHASE_EXIT);
            assert (dut.u_occ.gate_count_reg == 0);
            if (phase == PHASE_ENTER) assert (dut.u_occ.count_reg < dut.act_settle);
            if (phase == PHASE_TAIL) assert (dut.u_occ.count_reg <= 2);
            if (phase == PHASE_EXIT) assert (dut.u_occ.count_reg <= RESET_CYCLES);
            if (phase == PHASE_CAPTURE) begin
                assert (part <= PART_SETTLE_HIGH);
                if (part == PART_PULSE) begin
                    assert (dut.u_occ.count_reg < dut.act_pulses);
                end else begin
                    assert (dut.u_occ.count_reg < dut.act_settle);
                end
                if (part == PART_SETTLE_HIGH) begin
                    assert (dut.u_occ.patterns_done_reg >= 1);
                    assert (dut.u_occ.patterns_done_reg <= dut.act_patterns);
                end else begin
                    assert (dut.u_occ.patterns_done_reg < dut.act_patterns);
                end
            end
            if (phase == PHASE_STEP) begin
                assert ((segment == `CPO_BIST_SEG_CHAIN) || (segment == `CPO_BIST_SEG_LOAD) ||
                    (segment == `CPO_BIST_SEG_UNLOAD));
                if (segment == `CPO_BIST_SEG_CHAIN) begin
                    assert (chain_first && (dut.u_occ.patterns_done_reg == 0));
                    assert (step_count < chain_steps);
                    assert (dut.u_occ.step_last_reg == 2 * LENGTH + 1);
                end else begin
                    assert (step_count < shift_steps);
                    assert (dut.u_occ.step_last_reg == LENGTH + 1);
                end
                if (segment == `CPO_BIST_SEG_LOAD)
                    assert (dut.u_occ.patterns_done_reg < dut.act_patterns);
                if (segment == `CPO_BIST_SEG_UNLOAD)
                    assert (dut.u_occ.patterns_done_reg == dut.act_patterns);
                if (dut.u_occ.in_init_reg) begin
                    assert ((segment == `CPO_BIST_SEG_LOAD) && det && (step_count == 0));
                    assert (init_count < init_steps);
                end
                if (dut.u_occ.init_step_reg) assert (dut.u_occ.in_init_reg);
                if (dut.u_occ.wait_reg) assert (can_wait);
                assert (!(dut.u_occ.strobe_reg && dut.u_occ.init_step_reg));
                assert (!(dut.u_occ.wait_reg && step_final));
            end else begin
                assert (!dut.u_occ.strobe_reg && !dut.u_occ.init_step_reg && !dut.u_occ.wait_reg);
            end
            if ((phase == PHASE_ENTER) || (phase == PHASE_TAIL))
                assert (dut.u_occ.patterns_done_reg == 0);
            if ((seq_step == SEQ_OFFLINE) || (seq_step == SEQ_ENTER))
                assert (dut.u_occ.patterns_done_reg == 0);
            if (settings_taken) assert (dut.u_occ.patterns_done_reg <= dut.act_patterns);
            if (phase == PHASE_COMPARE) assert (dut.u_occ.patterns_done_reg == dut.act_patterns);

            // Read bursts in flight
            assert (8'(outstanding) ==
                8'(beats_owed) + (m_axi_arvalid ? 8'(m_axi_arlen) + 8'd1 : 8'd0));
            assert (7'(reserved) + 7'(dropping) == 7'(outstanding) + 7'(buffered));
            assert (buffered <= reserved);
            if (dut.u_fetch.head_valid_reg) assert (buffered != 0);
            assert (reserved <= `CPO_BIST_BUFFER_BEATS);
            assert (outstanding <= `CPO_BIST_BUFFER_BEATS);
            assert (dropping <= outstanding);
            assert (m_axi_arlen <= 7);
            if (dropping != 0) assert (dut.u_fetch.state_reg == FETCH_IDLE);
            if (!seq_running && (seq_step != SEQ_ONLINE) && (seq_step != SEQ_DRAIN))
                assert ((outstanding == 0) && (dropping == 0) &&
                    (dut.u_fetch.state_reg == FETCH_IDLE));
            if (dut.u_seq.fetch_start_reg) assert ((outstanding == 0) && (dropping == 0));
            if ((seq_step == SEQ_ONLINE) || (seq_step == SEQ_DRAIN))
                assert (dut.u_fetch.state_reg == FETCH_IDLE);
            if ((seq_step == SEQ_ONLINE) || (seq_step == SEQ_DRAIN))
                assert (!dut.u_seq.fetch_start_reg);
            if (dut.u_fetch.state_reg != FETCH_IDLE)
                assert (dut.u_seq.fetch_on_reg || dut.u_seq.fetch_stop_reg);
            if (dut.u_seq.fetch_on_reg) assert ((seq_step == SEQ_RUN) && det);
            if (dut.u_seq.fetch_stop_reg) assert (seq_step == SEQ_RUN);
            if (dut.u_seq.fetch_start_reg) assert (dut.u_seq.fetch_on_reg);
            if (dut.u_seq.fixed_reg) assert (!dut.u_seq.fetch_on_reg);
            if ((seq_step == SEQ_OFFLINE) || (seq_step == SEQ_ENTER)) assert (!dut.u_seq.fixed_reg);

            assert (busy_count <= BUSY_MAX);
            if (busy) begin
                assert (VALUE_W'(busy_count) <= bound);
                assert (VALUE_W'(busy_count) + test_left <= bound);
            end
        end
    end

    // Cover the checked events
    for (genvar core = 0; core < CORES; core++) begin : g_cover
        always @(*) begin
            if (COVER && settled) begin
                cover (req_q[core] && !offline_req[core] && g_exit[core].entered);
                cover (req_q[core] && !offline_req[core] && !g_exit[core].entered && ack_q[core]);
                cover (req_q[core] && !offline_req[core] && deny_q[core]);
            end
        end
    end

endmodule
