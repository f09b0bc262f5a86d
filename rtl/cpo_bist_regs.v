// BIST register file

`include "cpo_bist_defs.vh"

module cpo_bist_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`CPO_BIST_APB_DATA_W/8-1:0] s_apb_pstrb,
    // Every register is open to every master, so the protection attributes are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_apb_pready,
    output wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pslverr,

    // Commands
    output wire cmd_start,
    output wire cmd_abort,

    // Sequencer status
    input wire seq_idle,
    input wire seq_pending,
    input wire [`CPO_BIST_STEP_ID_W-1:0] seq_step,
    input wire test_done,
    input wire [`CPO_BIST_RES_W-1:0] test_result,
    input wire [`CPO_BIST_PATTERNS_W-1:0] patterns_done,
    input wire [`CPO_BIST_CHAIN_IDX_W-1:0] fail_first,
    input wire [`CPO_BIST_CHAIN_CNT_W-1:0] fail_count,
    input wire [`CPO_BIST_STATE_W-1:0] signature,

    // Active settings
    output wire [`CPO_BIST_CORE_W-1:0] act_core,
    output wire [`CPO_BIST_MODE_W-1:0] act_mode,
    output wire act_chain_first,
    output wire [`CPO_BIST_PULSES_W-1:0] act_pulses,
    output wire [`CPO_BIST_SETTLE_W-1:0] act_settle,
    output wire [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    output wire [`CPO_BIST_INIT_W-1:0] act_init,
    output wire [`CPO_BIST_LENGTH_W-1:0] act_length,
    output wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    output wire [`CPO_BIST_STATE_W-1:0] act_seed,
    output wire [`CPO_BIST_CHAINS-1:0] act_mask,
    output wire [`CPO_BIST_ADDR_W-5:0] act_base,
    output wire [`CPO_BIST_STATE_W-1:0] act_expect,
    output wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_offline,
    output wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch,

    // Interrupt and dual-rail fault
    output wire irq_o,
    output wire [1:0] fault_o
);

    localparam DATA_W = `CPO_BIST_APB_DATA_W;
    localparam ADDR_W = `CPO_BIST_APB_ADDR_W;
    localparam STRB_W = `CPO_BIST_APB_DATA_W / 8;
    localparam STATE_W = `CPO_BIST_STATE_W;
    localparam HALF_W = `CPO_BIST_STATE_W / 2;
    localparam BASE_W = `CPO_BIST_ADDR_W - 4;
    localparam BASE_LO_W = DATA_W - 4;
    localparam BASE_HI_W = BASE_W - BASE_LO_W;
    localparam CORE_W = `CPO_BIST_CORE_W;
    localparam MODE_W = `CPO_BIST_MODE_W;
    localparam PULSES_W = `CPO_BIST_PULSES_W;
    localparam SETTLE_W = `CPO_BIST_SETTLE_W;
    localparam DIVIDER_W = `CPO_BIST_DIVIDER_W;
    localparam INIT_W = `CPO_BIST_INIT_W;
    localparam LENGTH_W = `CPO_BIST_LENGTH_W;
    localparam PATTERNS_W = `CPO_BIST_PATTERNS_W;
    localparam TMO_W = `CPO_BIST_TMO_LOG_W;
    localparam STEP_W = `CPO_BIST_STEP_ID_W;
    localparam RES_W = `CPO_BIST_RES_W;
    localparam [STRB_W-1:0] FULL_STRB = {STRB_W{1'b1}};

    // Field positions
    localparam CTRL_START_BIT = 0;
    localparam CTRL_ABORT_BIT = 1;
    localparam STATUS_BUSY_BIT = 0;
    localparam STATUS_PENDING_BIT = 1;
    localparam STATUS_STEP_LSB = 4;
    localparam STATUS_RESULT_LSB = 8;
    localparam MODE_CHAIN_FIRST_BIT = 4;
    localparam CAPTURE_PULSES_LSB = 0;
    localparam CAPTURE_SETTLE_LSB = 8;
    localparam CAPTURE_DIVIDER_LSB = 16;
    localparam BASE_LO_LSB = 4;
    localparam TIMEOUT_OFFLINE_LSB = 0;
    localparam TIMEOUT_FETCH_LSB = 8;
    localparam FAIL_FIRST_LSB = 0;
    localparam FAIL_COUNT_LSB = 8;

    // Bits that each writable register keeps
    localparam [DATA_W-1:0] CTRL_FIELDS = 32'h0000_0003;
    localparam [DATA_W-1:0] FLAG_FIELDS = 32'h0000_0001;
    localparam [DATA_W-1:0] CORE_FIELDS = 32'h0000_0003;
    localparam [DATA_W-1:0] MODE_FIELDS = 32'h0000_0013;
    localparam [DATA_W-1:0] CAPTURE_FIELDS = 32'h001F_0F03;
    localparam [DATA_W-1:0] INIT_FIELDS = 32'h0000_000F;
    localparam [DATA_W-1:0] BASE_LO_FIELDS = 32'hFFFF_FFF0;
    localparam [DATA_W-1:0] BASE_HI_FIELDS = 32'h0000_00FF;
    localparam [DATA_W-1:0] TIMEOUT_FIELDS = 32'h0000_1F1F;

    // Setting limits
    localparam [PULSES_W-1:0] PULSES_MIN = 2'd1;
    localparam [PULSES_W-1:0] PULSES_MAX = 2'd2;
    localparam [SETTLE_W-1:0] SETTLE_MIN = `CPO_BIST_SETTLE_MIN;
    localparam [DIVIDER_W-1:0] DIVIDER_MIN = 5'd1;
    localparam [DIVIDER_W-1:0] DIVIDER_MAX = `CPO_BIST_DIVIDER_MAX;
    localparam [DATA_W-1:0] LENGTH_MIN = `CPO_BIST_LENGTH_MIN;
    localparam [DATA_W-1:0] LENGTH_MAX = `CPO_BIST_LENGTH_MAX;
    localparam [DATA_W-1:0] PATTERNS_MIN = 32'd1;
    localparam [DATA_W-1:0] PATTERNS_MAX = {{(DATA_W - PATTERNS_W) {1'b0}}, `CPO_BIST_PATTERNS_MAX};
    localparam [TMO_W-1:0] TMO_MIN = `CPO_BIST_TMO_LOG_MIN;
    localparam [TMO_W-1:0] TMO_MAX = `CPO_BIST_TMO_LOG_MAX;
    localparam [MODE_W-1:0] MODE_RESERVED = 2'd3;

    // Reset values
    localparam [PULSES_W-1:0] PULSES_RESET = 2'd1;
    localparam [SETTLE_W-1:0] SETTLE_RESET = 4'd2;
    localparam [DIVIDER_W-1:0] DIVIDER_RESET = 5'd1;
    localparam [LENGTH_W-1:0] LENGTH_RESET = 17'd16;
    localparam [PATTERNS_W-1:0] PATTERNS_RESET = 25'd1;
    localparam [STATE_W-1:0] SEED_RESET = 64'd1;
    localparam [TMO_W-1:0] TMO_RESET = 5'd16;

    // Transfer state
    reg pready_reg;
    reg decoded_reg;
    reg [ADDR_W-1:0] offset_reg;
    reg error_reg;
    reg start_write_reg;
    reg abort_write_reg;

    // Written settings
    reg [CORE_W-1:0] core_written_reg;
    reg [MODE_W-1:0] mode_written_reg;
    reg chain_first_written_reg;
    reg [PULSES_W-1:0] pulses_written_reg;
    reg [SETTLE_W-1:0] settle_written_reg;
    reg [DIVIDER_W-1:0] divider_written_reg;
    reg [INIT_W-1:0] init_written_reg;
    reg [LENGTH_W-1:0] length_written_reg;
    reg [PATTERNS_W-1:0] patterns_written_reg;
    reg [STATE_W-1:0] seed_written_reg;
    reg [STATE_W-1:0] mask_written_reg;
    reg [BASE_W-1:0] base_written_reg;
    reg [STATE_W-1:0] expect_written_reg;
    reg [TMO_W-1:0] tmo_offline_written_reg;
    reg [TMO_W-1:0] tmo_fetch_written_reg;

    // Active settings
    reg [CORE_W-1:0] core_active_reg;
    reg [MODE_W-1:0] mode_active_reg;
    reg chain_first_active_reg;
    reg [PULSES_W-1:0] pulses_active_reg;
    reg [SETTLE_W-1:0] settle_active_reg;
    reg [DIVIDER_W-1:0] divider_active_reg;
    reg [INIT_W-1:0] init_active_reg;
    reg [LENGTH_W-1:0] length_active_reg;
    reg [PATTERNS_W-1:0] patterns_active_reg;
    reg [STATE_W-1:0] seed_active_reg;
    reg [STATE_W-1:0] mask_active_reg;
    reg [BASE_W-1:0] base_active_reg;
    reg [STATE_W-1:0] expect_active_reg;
    reg [TMO_W-1:0] tmo_offline_active_reg;
    reg [TMO_W-1:0] tmo_fetch_active_reg;

    // Test status
    reg busy_reg;
    reg cmd_start_reg;
    reg cmd_abort_reg;
    reg [RES_W-1:0] result_reg;
    reg irq_reg;

    // Keep each fault rail in a flop of its own
    // Synthesis would otherwise join the two complementary registers into one flop and an
    // inverter, so that one upset would move both rails together.
    (* keep *) reg fault_ok_reg;
    (* keep *) reg fault_raised_reg;

    reg [DATA_W-1:0] test_count_reg;
    reg fail_stale_reg;
    reg patterns_stale_reg;
    reg signature_stale_reg;

    wire [DATA_W-1:0] pwdata;
    wire decode_en;
    wire access;
    wire write_en;
    wire start_request;
    wire abort_request;
    wire seed_missing;
    wire start_refused;
    wire start_accept;
    wire abort_accept;
    wire irq_clear;
    wire fault_clear;
    wire fault_result;
    wire irq_next;
    wire fault_next;
    wire [STEP_W-1:0] step_shown;
    wire [`CPO_BIST_CHAIN_IDX_W-1:0] first_shown;
    wire [`CPO_BIST_CHAIN_CNT_W-1:0] count_shown;
    wire [PATTERNS_W-1:0] patterns_shown;
    wire [STATE_W-1:0] signature_shown;
    wire static_error;
    wire ctrl_setup;
    reg value_ok;
    reg mapped;
    reg writable;
    reg [DATA_W-1:0] read_data;

    assign pwdata = s_apb_pwdata;

    // Decode in the setup phase
    // An access phase whose setup fell in reset is decoded in its first cycle
    // after reset, while PREADY is still low.
    assign decode_en = s_apb_psel && (!s_apb_penable || !decoded_reg);
    assign access = s_apb_psel && s_apb_penable && decoded_reg;

    // Check the written value
    always @(*) begin
        case (s_apb_paddr)
            `CPO_BIST_REG_CTRL:
            value_ok = ((pwdata & ~CTRL_FIELDS) == {DATA_W{1'b0}}) &&
                !(pwdata[CTRL_START_BIT] && pwdata[CTRL_ABORT_BIT]);
            `CPO_BIST_REG_IRQ_STATUS: value_ok = ((pwdata & ~FLAG_FIELDS) == {DATA_W{1'b0}});
            `CPO_BIST_REG_FAULT_STATUS: value_ok = ((pwdata & ~FLAG_FIELDS) == {DATA_W{1'b0}});
            `CPO_BIST_REG_CORE: value_ok = ((pwdata & ~CORE_FIELDS) == {DATA_W{1'b0}});
            `CPO_BIST_REG_MODE:
            value_ok = ((pwdata & ~MODE_FIELDS) == {DATA_W{1'b0}}) &&
                (pwdata[MODE_W-1:0] != MODE_RESERVED);
            `CPO_BIST_REG_CAPTURE:
            value_ok = ((pwdata & ~CAPTURE_FIELDS) == {DATA_W{1'b0}}) &&
                (pwdata[CAPTURE_PULSES_LSB+:PULSES_W] >= PULSES_MIN) &&
                (pwdata[CAPTURE_PULSES_LSB+:PULSES_W] <= PULSES_MAX) &&
                (pwdata[CAPTURE_SETTLE_LSB+:SETTLE_W] >= SETTLE_MIN) &&
                (pwdata[CAPTURE_DIVIDER_LSB+:DIVIDER_W] >= DIVIDER_MIN) &&
                (pwdata[CAPTURE_DIVIDER_LSB+:DIVIDER_W] <= DIVIDER_MAX);
            `CPO_BIST_REG_INIT: value_ok = ((pwdata & ~INIT_FIELDS) == {DATA_W{1'b0}});
            `CPO_BIST_REG_LENGTH: value_ok = (pwdata >= LENGTH_MIN) && (pwdata <= LENGTH_MAX);
            `CPO_BIST_REG_PATTERNS: value_ok = (pwdata >= PATTERNS_MIN) && (pwdata <= PATTERNS_MAX);
            `CPO_BIST_REG_BASE_LO: value_ok = ((pwdata & ~BASE_LO_FIELDS) == {DATA_W{1'b0}});
            `CPO_BIST_REG_BASE_HI: value_ok = ((pwdata & ~BASE_HI_FIELDS) == {DATA_W{1'b0}});
            `CPO_BIST_REG_TIMEOUT:
            value_ok = ((pwdata & ~TIMEOUT_FIELDS) == {DATA_W{1'b0}}) &&
                (pwdata[TIMEOUT_OFFLINE_LSB+:TMO_W] >= TMO_MIN) &&
                (pwdata[TIMEOUT_OFFLINE_LSB+:TMO_W] <= TMO_MAX) &&
                (pwdata[TIMEOUT_FETCH_LSB+:TMO_W] >= TMO_MIN) &&
                (pwdata[TIMEOUT_FETCH_LSB+:TMO_W] <= TMO_MAX);
            default: value_ok = 1'b1;
        endcase
    end

    // Sort the address
    always @(*) begin
        mapped   = 1'b1;
        writable = 1'b1;
        case (s_apb_paddr)
            `CPO_BIST_REG_ID: writable = 1'b0;
            `CPO_BIST_REG_VERSION: writable = 1'b0;
            `CPO_BIST_REG_STATUS: writable = 1'b0;
            `CPO_BIST_REG_PATTERNS_DONE: writable = 1'b0;
            `CPO_BIST_REG_FAIL_CHAIN: writable = 1'b0;
            `CPO_BIST_REG_SIG_LO: writable = 1'b0;
            `CPO_BIST_REG_SIG_HI: writable = 1'b0;
            `CPO_BIST_REG_TEST_COUNT: writable = 1'b0;
            `CPO_BIST_REG_CTRL,
            `CPO_BIST_REG_IRQ_STATUS,
            `CPO_BIST_REG_FAULT_STATUS,
            `CPO_BIST_REG_CORE,
            `CPO_BIST_REG_MODE,
            `CPO_BIST_REG_CAPTURE,
            `CPO_BIST_REG_INIT,
            `CPO_BIST_REG_LENGTH,
            `CPO_BIST_REG_PATTERNS,
            `CPO_BIST_REG_SEED_LO,
            `CPO_BIST_REG_SEED_HI,
            `CPO_BIST_REG_MASK_LO,
            `CPO_BIST_REG_MASK_HI,
            `CPO_BIST_REG_BASE_LO,
            `CPO_BIST_REG_BASE_HI,
            `CPO_BIST_REG_EXPECT_LO,
            `CPO_BIST_REG_EXPECT_HI,
            `CPO_BIST_REG_TIMEOUT:
            writable = 1'b1;
            default: begin
                mapped   = 1'b0;
                writable = 1'b0;
            end
        endcase
    end

    // Register the decode
    assign static_error = !mapped || (s_apb_pwrite &&
        (!writable || (s_apb_pstrb != FULL_STRB) || !value_ok));
    assign ctrl_setup = s_apb_pwrite && (s_apb_paddr == `CPO_BIST_REG_CTRL) && !static_error;

    always @(posedge clk) begin
        if (!rst_n) begin
            decoded_reg <= 1'b0;
            offset_reg <= {ADDR_W{1'b0}};
            error_reg <= 1'b0;
            start_write_reg <= 1'b0;
            abort_write_reg <= 1'b0;
        end else if (decode_en) begin
            decoded_reg <= 1'b1;
            offset_reg <= s_apb_paddr;
            error_reg <= static_error;
            start_write_reg <= ctrl_setup && pwdata[CTRL_START_BIT];
            abort_write_reg <= ctrl_setup && pwdata[CTRL_ABORT_BIT];
        end else if (access) begin
            decoded_reg <= 1'b0;
        end
    end

    // Open the port one cycle after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            pready_reg <= 1'b0;
        end else begin
            pready_reg <= 1'b1;
        end
    end

    // Resolve commands in the access phase
    assign write_en = access && s_apb_pwrite && !error_reg;
    assign start_request = access && start_write_reg;
    assign abort_request = access && abort_write_reg;
    assign seed_missing = (mode_written_reg == `CPO_BIST_MODE_PRPG) &&
        (seed_written_reg == {STATE_W{1'b0}});
    assign start_refused = busy_reg || seq_pending || !seq_idle || seed_missing;
    assign start_accept = start_request && !start_refused;
    // Take an abort only before the test's end, so one written as busy falls does nothing
    assign abort_accept = abort_request && busy_reg && !test_done;

    // Write settings
    always @(posedge clk) begin
        if (!rst_n) begin
            core_written_reg <= {CORE_W{1'b0}};
            mode_written_reg <= `CPO_BIST_MODE_PRPG;
            chain_first_written_reg <= 1'b0;
            pulses_written_reg <= PULSES_RESET;
            settle_written_reg <= SETTLE_RESET;
            divider_written_reg <= DIVIDER_RESET;
            init_written_reg <= {INIT_W{1'b0}};
            length_written_reg <= LENGTH_RESET;
            patterns_written_reg <= PATTERNS_RESET;
            seed_written_reg <= SEED_RESET;
            mask_written_reg <= {STATE_W{1'b0}};
            base_written_reg <= {BASE_W{1'b0}};
            expect_written_reg <= {STATE_W{1'b0}};
            tmo_offline_written_reg <= TMO_RESET;
            tmo_fetch_written_reg <= TMO_RESET;
        end else if (write_en) begin
            case (offset_reg)
                `CPO_BIST_REG_CORE: core_written_reg <= pwdata[CORE_W-1:0];
                `CPO_BIST_REG_MODE: begin
                    mode_written_reg <= pwdata[MODE_W-1:0];
                    chain_first_written_reg <= pwdata[MODE_CHAIN_FIRST_BIT];
                end
                `CPO_BIST_REG_CAPTURE: begin
                    pulses_written_reg  <= pwdata[CAPTURE_PULSES_LSB+:PULSES_W];
                    settle_written_reg  <= pwdata[CAPTURE_SETTLE_LSB+:SETTLE_W];
                    divider_written_reg <= pwdata[CAPTURE_DIVIDER_LSB+:DIVIDER_W];
                end
                `CPO_BIST_REG_INIT: init_written_reg <= pwdata[INIT_W-1:0];
                `CPO_BIST_REG_LENGTH: length_written_reg <= pwdata[LENGTH_W-1:0];
                `CPO_BIST_REG_PATTERNS: patterns_written_reg <= pwdata[PATTERNS_W-1:0];
                `CPO_BIST_REG_SEED_LO: seed_written_reg[HALF_W-1:0] <= pwdata;
                `CPO_BIST_REG_SEED_HI: seed_written_reg[STATE_W-1:HALF_W] <= pwdata;
                `CPO_BIST_REG_MASK_LO: mask_written_reg[HALF_W-1:0] <= pwdata;
                `CPO_BIST_REG_MASK_HI: mask_written_reg[STATE_W-1:HALF_W] <= pwdata;
                `CPO_BIST_REG_BASE_LO:
                base_written_reg[BASE_LO_W-1:0] <= pwdata[BASE_LO_LSB+:BASE_LO_W];
                `CPO_BIST_REG_BASE_HI:
                base_written_reg[BASE_W-1:BASE_LO_W] <= pwdata[BASE_HI_W-1:0];
                `CPO_BIST_REG_EXPECT_LO: expect_written_reg[HALF_W-1:0] <= pwdata;
                `CPO_BIST_REG_EXPECT_HI: expect_written_reg[STATE_W-1:HALF_W] <= pwdata;
                `CPO_BIST_REG_TIMEOUT: begin
                    tmo_offline_written_reg <= pwdata[TIMEOUT_OFFLINE_LSB+:TMO_W];
                    tmo_fetch_written_reg   <= pwdata[TIMEOUT_FETCH_LSB+:TMO_W];
                end
                default: begin
                end
            endcase
        end
    end

    // Take the active copy at a start
    always @(posedge clk) begin
        if (!rst_n) begin
            core_active_reg <= {CORE_W{1'b0}};
            mode_active_reg <= `CPO_BIST_MODE_PRPG;
            chain_first_active_reg <= 1'b0;
            pulses_active_reg <= PULSES_RESET;
            settle_active_reg <= SETTLE_RESET;
            divider_active_reg <= DIVIDER_RESET;
            init_active_reg <= {INIT_W{1'b0}};
            length_active_reg <= LENGTH_RESET;
            patterns_active_reg <= PATTERNS_RESET;
            seed_active_reg <= SEED_RESET;
            mask_active_reg <= {STATE_W{1'b0}};
            base_active_reg <= {BASE_W{1'b0}};
            expect_active_reg <= {STATE_W{1'b0}};
            tmo_offline_active_reg <= TMO_RESET;
            tmo_fetch_active_reg <= TMO_RESET;
        end else if (start_accept) begin
            core_active_reg <= core_written_reg;
            mode_active_reg <= mode_written_reg;
            chain_first_active_reg <= chain_first_written_reg;
            pulses_active_reg <= pulses_written_reg;
            settle_active_reg <= settle_written_reg;
            divider_active_reg <= divider_written_reg;
            init_active_reg <= init_written_reg;
            length_active_reg <= length_written_reg;
            patterns_active_reg <= patterns_written_reg;
            seed_active_reg <= seed_written_reg;
            mask_active_reg <= mask_written_reg;
            base_active_reg <= base_written_reg;
            expect_active_reg <= expect_written_reg;
            tmo_offline_active_reg <= tmo_offline_written_reg;
            tmo_fetch_active_reg <= tmo_fetch_written_reg;
        end
    end

    // Track the test
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 1'b0;
            cmd_start_reg <= 1'b0;
            cmd_abort_reg <= 1'b0;
            result_reg <= `CPO_BIST_RES_NONE;
            test_count_reg <= {DATA_W{1'b0}};
        end else begin
            cmd_start_reg <= start_accept;
            cmd_abort_reg <= abort_accept;
            if (start_accept) begin
                busy_reg <= 1'b1;
            end else if (test_done) begin
                busy_reg <= 1'b0;
            end
            if (test_done) begin
                result_reg <= test_result;
                test_count_reg <= test_count_reg + 1'b1;
            end
        end
    end

    // Raise the interrupt and the fault
    // A test end in the cycle of a clear wins, so no end goes unseen.
    assign irq_clear = write_en && (offset_reg == `CPO_BIST_REG_IRQ_STATUS) && pwdata[0];
    assign fault_clear = write_en && (offset_reg == `CPO_BIST_REG_FAULT_STATUS) && pwdata[0];
    assign fault_result = (test_result == `CPO_BIST_RES_SIG_FAIL) ||
        (test_result == `CPO_BIST_RES_CHAIN_FAIL) || (test_result == `CPO_BIST_RES_OFFLINE_TMO);
    assign irq_next = test_done || (irq_reg && !irq_clear);
    assign fault_next = (test_done && fault_result) || (fault_raised_reg && !fault_clear);

    // Drive the fault rails from two flops
    always @(posedge clk) begin
        if (!rst_n) begin
            irq_reg <= 1'b0;
            fault_ok_reg <= 1'b1;
            fault_raised_reg <= 1'b0;
        end else begin
            irq_reg <= irq_next;
            fault_ok_reg <= !fault_next;
            fault_raised_reg <= fault_next;
        end
    end

    // Hide the last test's results until the units clear them
    // The response and waveform units clear a cycle or two after the start, and a
    // read can come sooner, so the old values read as 0 until their source is 0.
    always @(posedge clk) begin
        if (!rst_n) begin
            fail_stale_reg <= 1'b0;
            patterns_stale_reg <= 1'b0;
            signature_stale_reg <= 1'b0;
        end else if (start_accept) begin
            fail_stale_reg <= 1'b1;
            patterns_stale_reg <= 1'b1;
            signature_stale_reg <= 1'b1;
        end else begin
            if ((fail_first == {`CPO_BIST_CHAIN_IDX_W{1'b0}}) &&
                (fail_count == {`CPO_BIST_CHAIN_CNT_W{1'b0}})) begin
                fail_stale_reg <= 1'b0;
            end
            if (patterns_done == {PATTERNS_W{1'b0}}) begin
                patterns_stale_reg <= 1'b0;
            end
            if (signature == {STATE_W{1'b0}}) begin
                signature_stale_reg <= 1'b0;
            end
        end
    end

    // Read in the access phase
    assign step_shown = busy_reg ? seq_step : `CPO_BIST_ST_IDLE;
    assign first_shown = fail_stale_reg ? {`CPO_BIST_CHAIN_IDX_W{1'b0}} : fail_first;
    assign count_shown = fail_stale_reg ? {`CPO_BIST_CHAIN_CNT_W{1'b0}} : fail_count;
    assign patterns_shown = patterns_stale_reg ? {PATTERNS_W{1'b0}} : patterns_done;
    assign signature_shown = signature_stale_reg ? {STATE_W{1'b0}} : signature;

    always @(*) begin
        read_data = {DATA_W{1'b0}};
        case (offset_reg)
            `CPO_BIST_REG_ID: read_data = `CPO_BIST_ID_VALUE;
            `CPO_BIST_REG_VERSION: read_data = `CPO_BIST_VERSION_VALUE;
            `CPO_BIST_REG_STATUS: begin
                read_data[STATUS_BUSY_BIT] = busy_reg;
                read_data[STATUS_PENDING_BIT] = seq_pending;
                read_data[STATUS_STEP_LSB+:STEP_W] = step_shown;
                read_data[STATUS_RESULT_LSB+:RES_W] = result_reg;
            end
            `CPO_BIST_REG_IRQ_STATUS: read_data[0] = irq_reg;
            `CPO_BIST_REG_FAULT_STATUS: read_data[0] = fault_raised_reg;
            `CPO_BIST_REG_CORE: read_data[CORE_W-1:0] = core_written_reg;
            `CPO_BIST_REG_MODE: begin
                read_data[MODE_W-1:0] = mode_written_reg;
                read_data[MODE_CHAIN_FIRST_BIT] = chain_first_written_reg;
            end
            `CPO_BIST_REG_CAPTURE: begin
                read_data[CAPTURE_PULSES_LSB+:PULSES_W]   = pulses_written_reg;
                read_data[CAPTURE_SETTLE_LSB+:SETTLE_W]   = settle_written_reg;
                read_data[CAPTURE_DIVIDER_LSB+:DIVIDER_W] = divider_written_reg;
            end
            `CPO_BIST_REG_INIT: read_data[INIT_W-1:0] = init_written_reg;
            `CPO_BIST_REG_LENGTH: read_data[LENGTH_W-1:0] = length_written_reg;
            `CPO_BIST_REG_PATTERNS: read_data[PATTERNS_W-1:0] = patterns_written_reg;
            `CPO_BIST_REG_SEED_LO: read_data = seed_written_reg[HALF_W-1:0];
            `CPO_BIST_REG_SEED_HI: read_data = seed_written_reg[STATE_W-1:HALF_W];
            `CPO_BIST_REG_MASK_LO: read_data = mask_written_reg[HALF_W-1:0];
            `CPO_BIST_REG_MASK_HI: read_data = mask_written_reg[STATE_W-1:HALF_W];
            `CPO_BIST_REG_BASE_LO:
            read_data[BASE_LO_LSB+:BASE_LO_W] = base_written_reg[BASE_LO_W-1:0];
            `CPO_BIST_REG_BASE_HI: read_data[BASE_HI_W-1:0] = base_written_reg[BASE_W-1:BASE_LO_W];
            `CPO_BIST_REG_EXPECT_LO: read_data = expect_written_reg[HALF_W-1:0];
            `CPO_BIST_REG_EXPECT_HI: read_data = expect_written_reg[STATE_W-1:HALF_W];
            `CPO_BIST_REG_TIMEOUT: begin
                read_data[TIMEOUT_OFFLINE_LSB+:TMO_W] = tmo_offline_written_reg;
                read_data[TIMEOUT_FETCH_LSB+:TMO_W]   = tmo_fetch_written_reg;
            end
            `CPO_BIST_REG_PATTERNS_DONE: read_data[PATTERNS_W-1:0] = patterns_shown;
            `CPO_BIST_REG_FAIL_CHAIN: begin
                read_data[FAIL_FIRST_LSB+:`CPO_BIST_CHAIN_IDX_W] = first_shown;
                read_data[FAIL_COUNT_LSB+:`CPO_BIST_CHAIN_CNT_W] = count_shown;
            end
            `CPO_BIST_REG_SIG_LO: read_data = signature_shown[HALF_W-1:0];
            `CPO_BIST_REG_SIG_HI: read_data = signature_shown[STATE_W-1:HALF_W];
            `CPO_BIST_REG_TEST_COUNT: read_data = test_count_reg;
            default: read_data = {DATA_W{1'b0}};
        endcase
    end

    // Answer the access phase
    // The error is decided in the access cycle, because a start is refused on
    // the state of that cycle.
    assign s_apb_pready = pready_reg;
    assign s_apb_prdata = read_data;
    assign s_apb_pslverr = decoded_reg && (error_reg || (start_write_reg && start_refused));

    // Drive the commands and settings
    assign cmd_start = cmd_start_reg;
    assign cmd_abort = cmd_abort_reg;
    assign act_core = core_active_reg;
    assign act_mode = mode_active_reg;
    assign act_chain_first = chain_first_active_reg;
    assign act_pulses = pulses_active_reg;
    assign act_settle = settle_active_reg;
    assign act_divider = divider_active_reg;
    assign act_init = init_active_reg;
    assign act_length = length_active_reg;
    assign act_patterns = patterns_active_reg;
    assign act_seed = seed_active_reg;
    assign act_mask = mask_active_reg;
    assign act_base = base_active_reg;
    assign act_expect = expect_active_reg;
    assign act_tmo_offline = tmo_offline_active_reg;
    assign act_tmo_fetch = tmo_fetch_active_reg;
    assign irq_o = irq_reg;
    assign fault_o = {fault_raised_reg, fault_ok_reg};

endmodule
