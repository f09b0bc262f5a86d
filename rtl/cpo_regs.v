// Register file

`include "cpo_defs.vh"

module cpo_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`CPO_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`CPO_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`CPO_APB_DATA_W/8-1:0] s_apb_pstrb,
    // Every register is open to every master, so the protection attributes are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_apb_pready,
    output wire [`CPO_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pslverr,

    // Settings per pair
    output wire [2*`CPO_SKEW_W-1:0] cfg_skew,
    output wire [2*`CPO_INTERVAL_W-1:0] cfg_interval,
    output wire [2*`CPO_WMARK_W-1:0] cfg_wmark,
    output wire [2*`CPO_RETRY_W-1:0] cfg_retry_limit,
    output wire [2*`CPO_IMG_W-1:0] cfg_img_words,
    output wire [2*4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log,
    output wire [2*2*`CPO_TMO_LOG_W-1:0] cfg_tmo_written,
    output wire [2*`CPO_TMO_LOG_W-1:0] cfg_idle_log,
    output wire [2*`CPO_BOOT_W-1:0] cfg_boot,
    output wire [2*`CPO_BOOT_W-1:0] cfg_pboot,
    input wire [1:0] cfg_load,

    // Mode requests and fault clear
    output wire [1:0] mode_req_valid,
    output wire [2*`CPO_MODE_W-1:0] mode_req_mode,
    input wire [1:0] mode_req_ready,
    output wire [1:0] fault_clear,
    input wire [1:0] clear_ready,

    // Pair status
    input wire [2*`CPO_MODE_W-1:0] st_mode,
    input wire [2*`CPO_PH_W-1:0] st_phase,
    input wire [1:0] st_queued,
    input wire [2*`CPO_MODE_W-1:0] st_queued_mode,
    input wire [2*2-1:0] st_offline,

    // Events and fault records
    input wire [1:0] ev_ckpt,
    input wire [1:0] ev_rollback,
    input wire [1:0] ev_entry,
    input wire [1:0] ev_exit,
    input wire [1:0] ev_proterr,
    input wire [1:0] ev_selftest,
    input wire [2*2-1:0] ev_offline_deny,
    input wire [1:0] fault_event,
    input wire [2*`CPO_CAUSE_W-1:0] fault_cause,
    input wire [2*32-1:0] fault_detail,
    input wire [1:0] mismatch_event,
    input wire [2*`CPO_LANES-1:0] mismatch_lanes,

    // Dual-rail fault
    output wire [1:0] fault_o
);

    localparam DATA_W = `CPO_APB_DATA_W;
    localparam ADDR_W = `CPO_APB_ADDR_W;
    localparam OFFSET_W = 8;
    localparam STRB_W = `CPO_APB_DATA_W / 8;
    localparam [ADDR_W-1:0] BLOCK_MASK = 12'hF00;
    localparam [ADDR_W-1:0] COMMON_BASE = 12'h000;
    localparam [STRB_W-1:0] FULL_STRB = {STRB_W{1'b1}};

    // Reset values of the settings
    localparam [`CPO_SKEW_W-1:0] SKEW_RESET = 5'd2;
    localparam [`CPO_INTERVAL_W-1:0] INTERVAL_RESET = 17'd4096;
    localparam [`CPO_WMARK_W-1:0] WMARK_RESET = 7'd75;
    localparam [`CPO_RETRY_W-1:0] RETRY_RESET = 3'd3;
    localparam [`CPO_IMG_W-1:0] IMG_RESET = 10'd512;
    localparam [`CPO_TMO_LOG_W-1:0] TMO_RESET = 5'd16;
    localparam [`CPO_TMO_LOG_W-1:0] IDLE_RESET = 5'd12;
    localparam [4*`CPO_TMO_LOG_W-1:0] TMO_ALL_RESET = {4{TMO_RESET}};

    // Field positions
    localparam TMO_FIELD_STRIDE = 8;
    localparam [DATA_W-1:0] TMO_RESERVED = 32'hE0E0_E0E0;
    localparam STATUS_MODE_LSB = 0;
    localparam STATUS_PHASE_LSB = 4;
    localparam STATUS_QUEUED_BIT = 12;
    localparam STATUS_QUEUED_MODE_LSB = 16;
    localparam STATUS_FAULT_BIT = 20;
    localparam FAULT_VALID_BIT = 31;
    localparam SUMMARY_FAULT_O_LSB = 2;

    // Setting limits
    localparam [DATA_W-1:0] MODE_REQ_MAX = 32'd1;
    localparam [DATA_W-1:0] SKEW_MIN = `CPO_SKEW_MIN;
    localparam [DATA_W-1:0] SKEW_MAX = `CPO_SKEW_MAX;
    localparam [DATA_W-1:0] INTERVAL_MIN = `CPO_INTERVAL_MIN;
    localparam [DATA_W-1:0] INTERVAL_MAX = `CPO_INTERVAL_MAX;
    localparam [DATA_W-1:0] WMARK_MIN = `CPO_WMARK_MIN;
    localparam [DATA_W-1:0] WMARK_MAX = `CPO_WMARK_MAX;
    localparam [DATA_W-1:0] RETRY_MAX = 32'd7;
    localparam [DATA_W-1:0] IMG_MIN = `CPO_IMG_MIN;
    localparam [DATA_W-1:0] IMG_MAX = `CPO_IMG_MAX;
    localparam [`CPO_TMO_LOG_W-1:0] TMO_MIN = `CPO_TMO_LOG_MIN;
    localparam [`CPO_TMO_LOG_W-1:0] TMO_MAX = `CPO_TMO_LOG_MAX;
    localparam [DATA_W-1:0] IDLE_MIN = `CPO_IDLE_LOG_MIN;
    localparam [DATA_W-1:0] IDLE_MAX = `CPO_IDLE_LOG_MAX;
    localparam [DATA_W-1:0] CLEAR_VALUE = 32'd1;

    // Transfer state
    reg decoded_reg;
    reg [`CPO_PAIRS-1:0] pair_sel_reg;
    reg [OFFSET_W-1:0] offset_reg;
    reg static_error_reg;
    reg [DATA_W-1:0] rdata_reg;
    reg [DATA_W-1:0] cycle_reg;
    reg [DATA_W-1:0] cycle_ahead_reg;

    // Keep each fault rail in a flop of its own
    // Synthesis would otherwise join the two complementary registers into one flop and an
    // inverter, so that one upset would move both rails together.
    (* keep *) reg fault_ok_reg;
    (* keep *) reg fault_fatal_reg;

    wire [DATA_W-1:0] pwdata;
    wire [OFFSET_W-1:0] offset;
    wire [ADDR_W-1:0] block;
    wire decode_en;
    wire access;
    wire write_access;
    wire common_hit;
    wire [`CPO_PAIRS-1:0] pair_hit;
    wire [`CPO_PAIRS*DATA_W-1:0] pair_rdata;
    wire [`CPO_PAIRS-1:0] pair_mapped;
    wire [`CPO_PAIRS-1:0] pair_writable;
    wire [`CPO_PAIRS-1:0] pair_refused;
    wire [`CPO_PAIRS-1:0] fault_valid;
    wire [`CPO_PAIRS-1:0] fault_valid_next;
    wire any_fault_next;
    reg [DATA_W-1:0] common_rdata;
    reg common_mapped;
    reg value_ok;
    wire read_mapped;
    reg [DATA_W-1:0] rdata_next;
    reg static_error_next;
    integer index;

    assign pwdata = s_apb_pwdata;
    assign offset = s_apb_paddr[OFFSET_W-1:0];
    assign block = s_apb_paddr & BLOCK_MASK;
    assign common_hit = (block == COMMON_BASE);

    // Decode in the setup phase
    // Read data and errors are registered at the end of the setup phase, so a read
    // returns the value of its setup cycle. An access phase whose setup fell in
    // reset takes one wait state to decode.
    assign decode_en = s_apb_psel && (!s_apb_penable || !decoded_reg);
    assign access = s_apb_psel && s_apb_penable && decoded_reg;
    assign write_access = access && s_apb_pwrite && !static_error_reg;

    // Read the common block
    always @(*) begin
        common_mapped = 1'b1;
        common_rdata  = {DATA_W{1'b0}};
        case (s_apb_paddr)
            `CPO_REG_ID: common_rdata = `CPO_ID_VALUE;
            `CPO_REG_VERSION: common_rdata = `CPO_VERSION_VALUE;
            `CPO_REG_CYCLE: common_rdata = cycle_ahead_reg;
            `CPO_REG_FAULT_SUMMARY: begin
                common_rdata[`CPO_PAIRS-1:0] = fault_valid;
                common_rdata[SUMMARY_FAULT_O_LSB+:2] = fault_o;
            end
            default: common_mapped = 1'b0;
        endcase
    end

    // Check the written value
    always @(*) begin
        case (offset)
            `CPO_REG_MODE_REQ: value_ok = (pwdata <= MODE_REQ_MAX);
            `CPO_REG_SKEW: value_ok = (pwdata >= SKEW_MIN) && (pwdata <= SKEW_MAX);
            `CPO_REG_INTERVAL: value_ok = (pwdata >= INTERVAL_MIN) && (pwdata <= INTERVAL_MAX);
            `CPO_REG_WATERMARK: value_ok = (pwdata >= WMARK_MIN) && (pwdata <= WMARK_MAX);
            `CPO_REG_RETRY_LIMIT: value_ok = (pwdata <= RETRY_MAX);
            `CPO_REG_IMAGE_WORDS: value_ok = (pwdata >= IMG_MIN) && (pwdata <= IMG_MAX);
            `CPO_REG_TIMEOUT:
            value_ok = ((pwdata & TMO_RESERVED) == {DATA_W{1'b0}}) &&
                (pwdata[0*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] >= TMO_MIN) &&
                (pwdata[0*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] <= TMO_MAX) &&
                (pwdata[1*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] >= TMO_MIN) &&
                (pwdata[1*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] <= TMO_MAX) &&
                (pwdata[2*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] >= TMO_MIN) &&
                (pwdata[2*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] <= TMO_MAX) &&
                (pwdata[3*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] >= TMO_MIN) &&
                (pwdata[3*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] <= TMO_MAX);
            `CPO_REG_IDLE: value_ok = (pwdata >= IDLE_MIN) && (pwdata <= IDLE_MAX);
            `CPO_REG_FAULT_CLEAR: value_ok = (pwdata == CLEAR_VALUE);
            default: value_ok = 1'b1;
        endcase
    end

    assign read_mapped = (common_hit && common_mapped) || (|(pair_hit & pair_mapped));

    // Select read data and the static error
    always @(*) begin
        rdata_next = {DATA_W{1'b0}};
        static_error_next = 1'b1;
        if (common_hit) begin
            static_error_next = !common_mapped || s_apb_pwrite;
            rdata_next = common_rdata;
        end
        for (index = 0; index < `CPO_PAIRS; index = index + 1) begin
            if (pair_hit[index]) begin
                static_error_next = !pair_mapped[index] || (s_apb_pwrite &&
                    (!pair_writable[index] || (s_apb_pstrb != FULL_STRB) || !value_ok));
                rdata_next = pair_rdata[index*DATA_W+:DATA_W];
            end
        end
        // Clear the data of writes and unmapped reads, leaving the slower value checks out
        if (s_apb_pwrite || !read_mapped) begin
            rdata_next = {DATA_W{1'b0}};
        end
    end

    // Register the decode
    always @(posedge clk) begin
        if (!rst_n) begin
            decoded_reg <= 1'b0;
            pair_sel_reg <= {`CPO_PAIRS{1'b0}};
            offset_reg <= {OFFSET_W{1'b0}};
            static_error_reg <= 1'b0;
            rdata_reg <= {DATA_W{1'b0}};
        end else if (decode_en) begin
            decoded_reg <= 1'b1;
            pair_sel_reg <= pair_hit;
            offset_reg <= offset;
            static_error_reg <= static_error_next;
            rdata_reg <= rdata_next;
        end else if (access) begin
            decoded_reg <= 1'b0;
        end
    end

    // Count cycles
    // Read data is taken in the setup cycle, so a read returns the count one
    // ahead, which is the value in its access cycle.
    always @(posedge clk) begin
        if (!rst_n) begin
            cycle_reg <= {DATA_W{1'b0}};
            cycle_ahead_reg <= {{(DATA_W - 1) {1'b0}}, 1'b1};
        end else begin
            cycle_reg <= cycle_ahead_reg;
            cycle_ahead_reg <= cycle_ahead_reg + 1'b1;
        end
    end

    genvar pair;
    generate
        for (pair = 0; pair < `CPO_PAIRS; pair = pair + 1) begin : g_pair
            localparam [31:0] BASE_FULL = {{(32 - ADDR_W){1'b0}}, `CPO_PAIR_BASE} + pair * {{(32 - ADDR_W){1'b0}}, `CPO_PAIR_STRIDE};
            localparam [ADDR_W-1:0] BASE = BASE_FULL[ADDR_W-1:0];

            // Written and active settings
            reg [`CPO_SKEW_W-1:0] skew_written_reg;
            reg [`CPO_INTERVAL_W-1:0] interval_written_reg;
            reg [`CPO_WMARK_W-1:0] wmark_written_reg;
            reg [`CPO_RETRY_W-1:0] retry_written_reg;
            reg [`CPO_IMG_W-1:0] img_written_reg;
            reg [4*`CPO_TMO_LOG_W-1:0] tmo_written_reg;
            reg [`CPO_TMO_LOG_W-1:0] idle_written_reg;
            reg [`CPO_SKEW_W-1:0] skew_active_reg;
            reg [`CPO_INTERVAL_W-1:0] interval_active_reg;
            reg [`CPO_WMARK_W-1:0] wmark_active_reg;
            reg [`CPO_RETRY_W-1:0] retry_active_reg;
            reg [`CPO_IMG_W-1:0] img_active_reg;
            reg [4*`CPO_TMO_LOG_W-1:0] tmo_active_reg;
            reg [`CPO_TMO_LOG_W-1:0] idle_active_reg;
            reg [`CPO_BOOT_W-1:0] boot_reg;
            reg [`CPO_BOOT_W-1:0] pboot_reg;
            reg [`CPO_MODE_W-1:0] mode_req_reg;

            // Counters and records
            reg [DATA_W-1:0] ckpt_count_reg;
            reg [DATA_W-1:0] rollback_count_reg;
            reg [DATA_W-1:0] entry_count_reg;
            reg [DATA_W-1:0] exit_count_reg;
            reg [DATA_W-1:0] refused_count_reg;
            reg [DATA_W-1:0] proterr_count_reg;
            reg [DATA_W-1:0] selftest_count_reg;
            reg [DATA_W-1:0] offline_deny_count_reg;
            reg fault_valid_reg;
            reg [`CPO_CAUSE_W-1:0] fault_cause_reg;
            reg [DATA_W-1:0] fault_detail_reg;
            reg [DATA_W-1:0] fault_count_reg;
            reg [DATA_W-1:0] mismatch_time_reg;
            reg [`CPO_LANES-1:0] mismatch_lane_reg;

            reg [DATA_W-1:0] read_data;
            reg mapped;
            reg writable;
            wire [`CPO_TMO_LOG_W-1:0] tmo_drain;
            wire [`CPO_TMO_LOG_W-1:0] tmo_flush;
            wire [`CPO_TMO_LOG_W-1:0] tmo_state;
            wire [`CPO_TMO_LOG_W-1:0] tmo_gate;
            wire pair_write;
            wire mode_write;
            wire mode_accept;
            wire mode_refuse;
            wire clear_write;
            wire in_fault;
            wire clear_accept;
            wire clear_refuse;
            reg mode_armed_reg;
            reg clear_armed_reg;

            assign pair_hit[pair] = (block == BASE);
            assign pair_mapped[pair] = mapped;
            assign pair_writable[pair] = writable;
            assign pair_rdata[pair*DATA_W+:DATA_W] = read_data;

            assign tmo_drain = tmo_written_reg[`CPO_TMO_DRAIN*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
            assign tmo_flush = tmo_written_reg[`CPO_TMO_FLUSH*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
            assign tmo_state = tmo_written_reg[`CPO_TMO_STATE*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];
            assign tmo_gate = tmo_written_reg[`CPO_TMO_GATE*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W];

            // Read the pair block
            always @(*) begin
                read_data = {DATA_W{1'b0}};
                mapped = 1'b1;
                writable = 1'b0;
                case (offset)
                    `CPO_REG_MODE_REQ: begin
                        read_data[`CPO_MODE_W-1:0] = mode_req_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_STATUS: begin
                        read_data[STATUS_MODE_LSB+:`CPO_MODE_W] = st_mode[pair*`CPO_MODE_W+:`CPO_MODE_W];
                        read_data[STATUS_PHASE_LSB+:`CPO_PH_W] = st_phase[pair*`CPO_PH_W+:`CPO_PH_W];
                        read_data[STATUS_QUEUED_BIT] = st_queued[pair];
                        read_data[STATUS_QUEUED_MODE_LSB+:`CPO_MODE_W] =
                            st_queued_mode[pair*`CPO_MODE_W+:`CPO_MODE_W];
                        read_data[STATUS_FAULT_BIT] = fault_valid_reg;
                        read_data[`CPO_STATUS_OFFLINE_EVEN_BIT] = st_offline[2*pair];
                        read_data[`CPO_STATUS_OFFLINE_ODD_BIT] = st_offline[2*pair+1];
                    end
                    `CPO_REG_SKEW: begin
                        read_data[`CPO_SKEW_W-1:0] = skew_written_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_INTERVAL: begin
                        read_data[`CPO_INTERVAL_W-1:0] = interval_written_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_WATERMARK: begin
                        read_data[`CPO_WMARK_W-1:0] = wmark_written_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_RETRY_LIMIT: begin
                        read_data[`CPO_RETRY_W-1:0] = retry_written_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_IMAGE_WORDS: begin
                        read_data[`CPO_IMG_W-1:0] = img_written_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_TIMEOUT: begin
                        read_data[0*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] = tmo_drain;
                        read_data[1*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] = tmo_flush;
                        read_data[2*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] = tmo_state;
                        read_data[3*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W] = tmo_gate;
                        writable = 1'b1;
                    end
                    `CPO_REG_BOOT_LO: begin
                        read_data = boot_reg[DATA_W-1:0];
                        writable  = 1'b1;
                    end
                    `CPO_REG_BOOT_HI: begin
                        read_data = boot_reg[`CPO_BOOT_W-1:DATA_W];
                        writable  = 1'b1;
                    end
                    `CPO_REG_PBOOT_LO: begin
                        read_data = pboot_reg[DATA_W-1:0];
                        writable  = 1'b1;
                    end
                    `CPO_REG_PBOOT_HI: begin
                        read_data = pboot_reg[`CPO_BOOT_W-1:DATA_W];
                        writable  = 1'b1;
                    end
                    `CPO_REG_IDLE: begin
                        read_data[`CPO_TMO_LOG_W-1:0] = idle_written_reg;
                        writable = 1'b1;
                    end
                    `CPO_REG_CNT_CKPT: read_data = ckpt_count_reg;
                    `CPO_REG_CNT_ROLLBACK: read_data = rollback_count_reg;
                    `CPO_REG_CNT_ENTRY: read_data = entry_count_reg;
                    `CPO_REG_CNT_EXIT: read_data = exit_count_reg;
                    `CPO_REG_CNT_REFUSED: read_data = refused_count_reg;
                    `CPO_REG_CNT_PROTERR: read_data = proterr_count_reg;
                    `CPO_REG_CNT_SELFTEST: read_data = selftest_count_reg;
                    `CPO_REG_CNT_OFFLINE_DENY: read_data = offline_deny_count_reg;
                    `CPO_REG_FAULT_CAUSE: begin
                        read_data[`CPO_CAUSE_W-1:0] = fault_cause_reg;
                        read_data[FAULT_VALID_BIT]  = fault_valid_reg;
                    end
                    `CPO_REG_FAULT_DETAIL: read_data = fault_detail_reg;
                    `CPO_REG_FAULT_COUNT: read_data = fault_count_reg;
                    `CPO_REG_FAULT_CLEAR: writable = 1'b1;
                    `CPO_REG_MISMATCH_TIME: read_data = mismatch_time_reg;
                    `CPO_REG_MISMATCH_LANE: read_data[`CPO_LANES-1:0] = mismatch_lane_reg;
                    default: mapped = 1'b0;
                endcase
            end

            // Resolve the access phase
            assign pair_write = write_access && pair_sel_reg[pair];
            assign mode_write = pair_write && (offset_reg == `CPO_REG_MODE_REQ);
            assign mode_accept = mode_write && mode_req_ready[pair];
            assign mode_refuse = mode_write && !mode_req_ready[pair];
            assign clear_write = pair_write && (offset_reg == `CPO_REG_FAULT_CLEAR);
            // Refuse a clear that meets a fault the record has not taken yet
            assign in_fault = (st_mode[pair*`CPO_MODE_W+:`CPO_MODE_W] == `CPO_MODE_FAULT) &&
                clear_ready[pair];
            assign clear_accept = clear_write && in_fault && pwdata[0];
            assign clear_refuse = clear_write && !in_fault;
            assign pair_refused[pair] = mode_refuse || clear_refuse;

            assign mode_req_valid[pair] = mode_accept;
            assign mode_req_mode[pair*`CPO_MODE_W+:`CPO_MODE_W] = pwdata[`CPO_MODE_W-1:0];
            assign fault_clear[pair] = clear_accept;

            // Write settings
            always @(posedge clk) begin
                if (!rst_n) begin
                    skew_written_reg <= SKEW_RESET;
                    interval_written_reg <= INTERVAL_RESET;
                    wmark_written_reg <= WMARK_RESET;
                    retry_written_reg <= RETRY_RESET;
                    img_written_reg <= IMG_RESET;
                    tmo_written_reg <= TMO_ALL_RESET;
                    idle_written_reg <= IDLE_RESET;
                    boot_reg <= {`CPO_BOOT_W{1'b0}};
                    pboot_reg <= {`CPO_BOOT_W{1'b0}};
                    mode_req_reg <= `CPO_MODE_SPLIT;
                end else if (pair_write) begin
                    case (offset_reg)
                        `CPO_REG_SKEW: skew_written_reg <= pwdata[`CPO_SKEW_W-1:0];
                        `CPO_REG_INTERVAL: interval_written_reg <= pwdata[`CPO_INTERVAL_W-1:0];
                        `CPO_REG_WATERMARK: wmark_written_reg <= pwdata[`CPO_WMARK_W-1:0];
                        `CPO_REG_RETRY_LIMIT: retry_written_reg <= pwdata[`CPO_RETRY_W-1:0];
                        `CPO_REG_IMAGE_WORDS: img_written_reg <= pwdata[`CPO_IMG_W-1:0];
                        `CPO_REG_TIMEOUT: begin
                            tmo_written_reg[`CPO_TMO_DRAIN*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] <=
                                pwdata[0*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W];
                            tmo_written_reg[`CPO_TMO_FLUSH*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] <=
                                pwdata[1*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W];
                            tmo_written_reg[`CPO_TMO_STATE*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] <=
                                pwdata[2*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W];
                            tmo_written_reg[`CPO_TMO_GATE*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] <=
                                pwdata[3*TMO_FIELD_STRIDE+:`CPO_TMO_LOG_W];
                        end
                        `CPO_REG_BOOT_LO: boot_reg[DATA_W-1:0] <= pwdata;
                        `CPO_REG_BOOT_HI: boot_reg[`CPO_BOOT_W-1:DATA_W] <= pwdata;
                        `CPO_REG_PBOOT_LO: pboot_reg[DATA_W-1:0] <= pwdata;
                        `CPO_REG_PBOOT_HI: pboot_reg[`CPO_BOOT_W-1:DATA_W] <= pwdata;
                        `CPO_REG_IDLE: idle_written_reg <= pwdata[`CPO_TMO_LOG_W-1:0];
                        `CPO_REG_MODE_REQ: begin
                            if (mode_accept) begin
                                mode_req_reg <= pwdata[`CPO_MODE_W-1:0];
                            end
                        end
                        default: begin
                        end
                    endcase
                end
            end

            // Load the active copy at entry
            // A setting written in the cycle of the load stays in the written copy
            // and takes effect at the next entry.
            always @(posedge clk) begin
                if (!rst_n) begin
                    skew_active_reg <= SKEW_RESET;
                    interval_active_reg <= INTERVAL_RESET;
                    wmark_active_reg <= WMARK_RESET;
                    retry_active_reg <= RETRY_RESET;
                    img_active_reg <= IMG_RESET;
                    tmo_active_reg <= TMO_ALL_RESET;
                    idle_active_reg <= IDLE_RESET;
                end else if (cfg_load[pair]) begin
                    skew_active_reg <= skew_written_reg;
                    interval_active_reg <= interval_written_reg;
                    wmark_active_reg <= wmark_written_reg;
                    retry_active_reg <= retry_written_reg;
                    img_active_reg <= img_written_reg;
                    tmo_active_reg <= tmo_written_reg;
                    idle_active_reg <= idle_written_reg;
                end
            end

            // Arm the refusal count in the setup phase
            // The count's enable must not start at PSEL, because synthesis feeds it in as the
            // carry of the counter's increment, a 32-stage chain that misses the clock. The
            // value checks stay out of the armed flags and join from their own register.
            always @(posedge clk) begin
                if (!rst_n) begin
                    mode_armed_reg  <= 1'b0;
                    clear_armed_reg <= 1'b0;
                end else begin
                    mode_armed_reg <= decode_en && pair_hit[pair] && s_apb_pwrite &&
                        (offset == `CPO_REG_MODE_REQ);
                    clear_armed_reg <= decode_en && pair_hit[pair] && s_apb_pwrite &&
                        (offset == `CPO_REG_FAULT_CLEAR);
                end
            end

            // Count events
            always @(posedge clk) begin
                if (!rst_n) begin
                    ckpt_count_reg <= {DATA_W{1'b0}};
                    rollback_count_reg <= {DATA_W{1'b0}};
                    entry_count_reg <= {DATA_W{1'b0}};
                    exit_count_reg <= {DATA_W{1'b0}};
                    refused_count_reg <= {DATA_W{1'b0}};
                    proterr_count_reg <= {DATA_W{1'b0}};
                    selftest_count_reg <= {DATA_W{1'b0}};
                    offline_deny_count_reg <= {DATA_W{1'b0}};
                end else begin
                    if (ev_ckpt[pair]) begin
                        ckpt_count_reg <= ckpt_count_reg + 1'b1;
                    end
                    if (ev_rollback[pair]) begin
                        rollback_count_reg <= rollback_count_reg + 1'b1;
                    end
                    if (ev_entry[pair]) begin
                        entry_count_reg <= entry_count_reg + 1'b1;
                    end
                    if (ev_exit[pair]) begin
                        exit_count_reg <= exit_count_reg + 1'b1;
                    end
                    // A clear refused while a core is offline counts, unlike other refused clears
                    if (!static_error_reg && ((mode_armed_reg && !mode_req_ready[pair]) ||
                        (clear_armed_reg && (|st_offline[2*pair+:2])))) begin
                        refused_count_reg <= refused_count_reg + 1'b1;
                    end
                    if (ev_proterr[pair]) begin
                        proterr_count_reg <= proterr_count_reg + 1'b1;
                    end
                    if (ev_selftest[pair]) begin
                        selftest_count_reg <= selftest_count_reg + 1'b1;
                    end
                    offline_deny_count_reg <= offline_deny_count_reg +
                        {{(DATA_W - 2) {1'b0}}, ev_offline_deny[2*pair] & ev_offline_deny[2*pair+1],
                         ev_offline_deny[2*pair] ^ ev_offline_deny[2*pair+1]};
                end
            end

            // Keep the first fault since the last clear
            assign fault_valid[pair] = fault_valid_reg;
            assign fault_valid_next[pair] = !clear_accept && (fault_valid_reg || fault_event[pair]);

            always @(posedge clk) begin
                if (!rst_n) begin
                    fault_valid_reg  <= 1'b0;
                    fault_cause_reg  <= `CPO_CAUSE_NONE;
                    fault_detail_reg <= {DATA_W{1'b0}};
                    fault_count_reg  <= {DATA_W{1'b0}};
                end else begin
                    fault_valid_reg <= fault_valid_next[pair];
                    if (clear_accept) begin
                        fault_cause_reg  <= `CPO_CAUSE_NONE;
                        fault_detail_reg <= {DATA_W{1'b0}};
                        fault_count_reg  <= {DATA_W{1'b0}};
                    end else if (fault_event[pair]) begin
                        if (!fault_valid_reg) begin
                            fault_cause_reg  <= fault_cause[pair*`CPO_CAUSE_W+:`CPO_CAUSE_W];
                            fault_detail_reg <= fault_detail[pair*DATA_W+:DATA_W];
                        end
                        if (fault_count_reg != {DATA_W{1'b1}}) begin
                            fault_count_reg <= fault_count_reg + 1'b1;
                        end
                    end
                end
            end

            // Stamp the last mismatch
            always @(posedge clk) begin
                if (!rst_n) begin
                    mismatch_time_reg <= {DATA_W{1'b0}};
                    mismatch_lane_reg <= {`CPO_LANES{1'b0}};
                end else if (mismatch_event[pair]) begin
                    mismatch_time_reg <= cycle_reg;
                    mismatch_lane_reg <= mismatch_lanes[pair*`CPO_LANES+:`CPO_LANES];
                end
            end

            // Drive the settings
            assign cfg_skew[pair*`CPO_SKEW_W+:`CPO_SKEW_W] = skew_active_reg;
            assign cfg_interval[pair*`CPO_INTERVAL_W+:`CPO_INTERVAL_W] = interval_active_reg;
            assign cfg_wmark[pair*`CPO_WMARK_W+:`CPO_WMARK_W] = wmark_active_reg;
            assign cfg_retry_limit[pair*`CPO_RETRY_W+:`CPO_RETRY_W] = retry_active_reg;
            assign cfg_img_words[pair*`CPO_IMG_W+:`CPO_IMG_W] = img_active_reg;
            assign cfg_tmo_log[pair*4*`CPO_TMO_LOG_W+:4*`CPO_TMO_LOG_W] = tmo_active_reg;
            assign cfg_tmo_written[pair*2*`CPO_TMO_LOG_W+:2*`CPO_TMO_LOG_W] = {
                tmo_flush, tmo_drain
            };
            assign cfg_idle_log[pair*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W] = idle_active_reg;
            assign cfg_boot[pair*`CPO_BOOT_W+:`CPO_BOOT_W] = boot_reg;
            assign cfg_pboot[pair*`CPO_BOOT_W+:`CPO_BOOT_W] = pboot_reg;
        end
    endgenerate

    // Drive the fault rails from two flops
    assign any_fault_next = |fault_valid_next;

    always @(posedge clk) begin
        if (!rst_n) begin
            fault_ok_reg <= 1'b1;
            fault_fatal_reg <= 1'b0;
        end else begin
            fault_ok_reg <= !any_fault_next;
            fault_fatal_reg <= any_fault_next;
        end
    end

    assign fault_o = {fault_fatal_reg, fault_ok_reg};

    // Answer the access phase
    assign s_apb_pready = decoded_reg;
    assign s_apb_prdata = rdata_reg;
    assign s_apb_pslverr = access && (static_error_reg || (|pair_refused));

endmodule
