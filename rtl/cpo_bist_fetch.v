// Pattern stream fetch

`include "cpo_bist_defs.vh"

module cpo_bist_fetch (
    input wire clk,
    input wire rst_n,

    // Active settings
    input wire [`CPO_BIST_BEAT_IDX_W-1:0] act_base,
    input wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    input wire [`CPO_BIST_LENGTH_W-1:0] act_length,
    input wire [`CPO_BIST_INIT_W-1:0] act_init,

    // Stream control
    input wire fetch_start,
    input wire fetch_stop,
    input wire take,
    output wire [`CPO_BIST_CHANNELS-1:0] slice,
    output wire stream_ready,
    output wire fetch_error,
    output wire idle,

    // AXI4 read address
    output wire [`CPO_BIST_ID_W-1:0] m_axi_arid,
    output wire [`CPO_BIST_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_BIST_LEN_W-1:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,

    // AXI4 read data
    // Beats are counted, so the ID and the last flag are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CPO_BIST_ID_W-1:0] m_axi_rid,
    input wire m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`CPO_BIST_DATA_W-1:0] m_axi_rdata,
    // EXOKAY counts as OKAY, so only the error bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

    // Stream and burst shape
    localparam BEAT_IDX_W = `CPO_BIST_BEAT_IDX_W;
    localparam PATTERNS_W = `CPO_BIST_PATTERNS_W;
    localparam STEP_W = `CPO_BIST_STEP_W;
    localparam DATA_W = `CPO_BIST_DATA_W;
    localparam CHANNELS = `CPO_BIST_CHANNELS;
    localparam BURST_OFFSET_W = 3;
    localparam GROUP_W = BEAT_IDX_W - BURST_OFFSET_W;
    localparam BYTE_OFFSET_W = 4;
    localparam SLICE_IDX_W = 4;
    localparam SLICES_PER_BEAT = DATA_W / CHANNELS;

    // Stream size product: patterns times steps per pattern, plus a rounding term
    localparam PRODUCT_W = PATTERNS_W + STEP_W;
    localparam SIZE_COUNT_W = 5;
    localparam [SIZE_COUNT_W-1:0] SIZE_ROUNDS = STEP_W;
    localparam SIZE_GROUP_W = PRODUCT_W - BYTE_OFFSET_W - BURST_OFFSET_W;

    // Buffer
    localparam BUFFER_BEATS = `CPO_BIST_BUFFER_BEATS;
    localparam PTR_W = $clog2(BUFFER_BEATS);
    localparam LEVEL_W = 6;
    localparam [LEVEL_W-1:0] BUFFER_LEVEL_MAX = BUFFER_BEATS;
    localparam [31:0] LAST_SLICE_INDEX = SLICES_PER_BEAT - 1;
    localparam [SLICE_IDX_W-1:0] LAST_SLICE = LAST_SLICE_INDEX[SLICE_IDX_W-1:0];
    localparam [STEP_W-1:0] PIPE_STEPS = `CPO_BIST_PIPE;

    // Fixed AR fields
    localparam [2:0] AXI_SIZE_16 = 3'd4;
    localparam [1:0] AXI_BURST_INCR = 2'b01;

    // Issue states
    localparam STATE_W = 3;
    localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
    localparam [STATE_W-1:0] STATE_SIZE = 3'd1;
    localparam [STATE_W-1:0] STATE_PLAN = 3'd2;
    localparam [STATE_W-1:0] STATE_TRIM = 3'd3;
    localparam [STATE_W-1:0] STATE_ISSUE = 3'd4;

    // Issue side
    reg [STATE_W-1:0] state_reg;
    reg [STATE_W-1:0] state_next;
    reg trim_reg;
    reg trim_next;
    reg [PATTERNS_W-1:0] size_high_reg;
    reg [PATTERNS_W-1:0] size_high_next;
    reg [STEP_W-1:0] size_low_reg;
    reg [STEP_W-1:0] size_low_next;
    reg [SIZE_COUNT_W-1:0] size_count_reg;
    reg [SIZE_COUNT_W-1:0] size_count_next;
    reg [GROUP_W-1:0] group_reg;
    reg [GROUP_W-1:0] group_next;
    reg [BURST_OFFSET_W-1:0] first_offset_reg;
    reg [BURST_OFFSET_W-1:0] first_offset_next;
    reg first_burst_reg;
    reg first_burst_next;
    reg [SIZE_GROUP_W-1:0] groups_left_reg;
    reg [SIZE_GROUP_W-1:0] groups_left_next;
    reg last_group_reg;
    reg last_group_next;
    reg [BURST_OFFSET_W-1:0] last_offset_reg;
    reg [BURST_OFFSET_W-1:0] last_offset_next;

    // AR channel
    reg arvalid_reg;
    reg arvalid_next;
    reg [BEAT_IDX_W-1:0] ar_beat_reg;
    reg [BEAT_IDX_W-1:0] ar_beat_next;
    reg [BURST_OFFSET_W-1:0] ar_len_reg;
    reg [BURST_OFFSET_W-1:0] ar_len_next;
    reg rready_reg;

    // Beat accounting
    reg [LEVEL_W-1:0] reserved_reg;
    reg [LEVEL_W-1:0] reserved_next;
    reg [LEVEL_W-1:0] outstanding_reg;
    reg [LEVEL_W-1:0] outstanding_next;
    reg [LEVEL_W-1:0] drop_reg;
    reg [LEVEL_W-1:0] drop_next;
    reg idle_reg;
    reg open_reg;
    reg open_next;
    reg error_seen_reg;
    reg error_seen_next;

    // Buffer and head beat
    reg [DATA_W-1:0] buffer_reg[0:BUFFER_BEATS-1];
    reg [PTR_W-1:0] write_ptr_reg;
    reg [PTR_W-1:0] write_ptr_next;
    reg [PTR_W-1:0] read_ptr_reg;
    reg [PTR_W-1:0] read_ptr_next;
    reg [LEVEL_W-1:0] level_reg;
    reg [LEVEL_W-1:0] level_next;
    reg [DATA_W-1:0] head_reg;
    reg head_valid_reg;
    reg head_valid_next;
    reg [SLICE_IDX_W-1:0] slice_index_reg;
    reg [SLICE_IDX_W-1:0] slice_index_next;

    wire flush;
    wire [PATTERNS_W-1:0] size_addend;
    wire [PATTERNS_W:0] size_sum;
    // The product's byte offset bits are unused
    /* verilator lint_off UNUSEDSIGNAL */
    wire [PRODUCT_W-1:0] size_product;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [SIZE_GROUP_W-1:0] size_group_count;
    wire [BURST_OFFSET_W-1:0] size_offset_end;
    wire size_borrow;
    wire size_single;
    wire [BURST_OFFSET_W-1:0] size_last_offset;
    wire [BURST_OFFSET_W-1:0] burst_start;
    wire [BURST_OFFSET_W-1:0] burst_end;
    wire [BURST_OFFSET_W-1:0] burst_len;
    wire [LEVEL_W:0] room_need;
    wire ar_free;
    wire issue;
    wire beat;
    wire store;
    wire error_beat;
    wire head_take;
    wire head_free;
    wire head_load;
    wire [PTR_W-1:0] load_ptr;
    wire [LEVEL_W-1:0] issue_beats;

    assign flush = fetch_start || fetch_stop;

    // Multiply by shift and add, one step bit a round
    // The high half starts at 16 x base offset + 15, so the product's beat bits give the
    // string's last beat plus one, counted from the start of the base's 128-byte group.
    assign size_addend = size_low_reg[0] ? act_patterns : {PATTERNS_W{1'b0}};
    assign size_sum = {1'b0, size_high_reg} + {1'b0, size_addend};
    assign size_product = {size_high_reg, size_low_reg};

    // Split the last beat into whole groups and an offset
    assign size_group_count = size_product[PRODUCT_W-1:BYTE_OFFSET_W+BURST_OFFSET_W];
    assign size_offset_end = size_product[BYTE_OFFSET_W+:BURST_OFFSET_W];
    assign size_borrow = (size_offset_end == {BURST_OFFSET_W{1'b0}});
    assign size_last_offset = size_offset_end - 1'b1;
    assign size_single = (size_group_count == {SIZE_GROUP_W{1'b0}}) ||
        ((size_group_count == {{(SIZE_GROUP_W - 1) {1'b0}}, 1'b1}) && size_borrow);

    // Shape the next burst
    assign burst_start = first_burst_reg ? first_offset_reg : {BURST_OFFSET_W{1'b0}};
    assign burst_end = last_group_reg ? last_offset_reg : {BURST_OFFSET_W{1'b1}};
    assign burst_len = burst_end - burst_start;
    assign room_need = {1'b0, reserved_reg} + {{(LEVEL_W - 2) {1'b0}}, burst_len} + 1'b1;
    assign ar_free = !arvalid_reg || m_axi_arready;
    assign issue = (state_reg == STATE_ISSUE) && !flush && ar_free &&
        (room_need <= {1'b0, BUFFER_LEVEL_MAX});
    assign issue_beats = {{(LEVEL_W - BURST_OFFSET_W) {1'b0}}, burst_len} + 1'b1;

    // Sort arriving beats
    assign beat = m_axi_rvalid && rready_reg && (outstanding_reg != 0);
    assign store = beat && (drop_reg == 0);
    assign error_beat = store && m_axi_rresp[1];

    // Pop slices from the head beat
    assign head_take = take && head_valid_reg;
    assign head_free = head_take && (slice_index_reg == LAST_SLICE);
    assign head_load = !flush &&
        (head_valid_reg ? (head_free && (level_reg > 1)) : (level_reg != 0));
    assign load_ptr = head_valid_reg ? read_ptr_reg + 1'b1 : read_ptr_reg;

    // Step the issue side
    always @(*) begin
        state_next = state_reg;
        size_high_next = size_high_reg;
        size_low_next = size_low_reg;
        size_count_next = size_count_reg;
        group_next = group_reg;
        first_offset_next = first_offset_reg;
        first_burst_next = first_burst_reg;
        groups_left_next = groups_left_reg;
        last_group_next = last_group_reg;
        last_offset_next = last_offset_reg;
        trim_next = trim_reg;
        case (state_reg)
            STATE_SIZE: begin
                size_high_next  = size_sum[PATTERNS_W:1];
                size_low_next   = {size_sum[0], size_low_reg[STEP_W-1:1]};
                size_count_next = size_count_reg - 1'b1;
                if (size_count_reg == 1) begin
                    state_next = STATE_PLAN;
                end
            end
            // Take the borrow a cycle later, off the path of the group count
            STATE_PLAN: begin
                groups_left_next = size_group_count;
                trim_next = size_borrow;
                last_group_next = size_single;
                last_offset_next = size_last_offset;
                state_next = STATE_TRIM;
            end
            STATE_TRIM: begin
                groups_left_next = groups_left_reg - {{(SIZE_GROUP_W - 1) {1'b0}}, trim_reg};
                state_next = STATE_ISSUE;
            end
            STATE_ISSUE: begin
                if (issue) begin
                    group_next = group_reg + 1'b1;
                    first_burst_next = 1'b0;
                    groups_left_next = groups_left_reg - 1'b1;
                    last_group_next = (groups_left_reg == 1);
                    if (last_group_reg) begin
                        state_next = STATE_IDLE;
                    end
                end
            end
            default: begin
            end
        endcase

        // Stop issuing after an error response
        if (error_beat) begin
            state_next = STATE_IDLE;
        end

        // Start sizing the new stream
        if (fetch_start) begin
            state_next = STATE_SIZE;
            size_high_next = {
                {(PATTERNS_W - BURST_OFFSET_W - BYTE_OFFSET_W) {1'b0}},
                act_base[BURST_OFFSET_W-1:0],
                {BYTE_OFFSET_W{1'b1}}
            };
            size_low_next = {{(STEP_W - `CPO_BIST_INIT_W) {1'b0}}, act_init} +
                {{(STEP_W - `CPO_BIST_LENGTH_W) {1'b0}}, act_length} + PIPE_STEPS;
            size_count_next = SIZE_ROUNDS;
            group_next = act_base[BEAT_IDX_W-1:BURST_OFFSET_W];
            first_offset_next = act_base[BURST_OFFSET_W-1:0];
            first_burst_next = 1'b1;
        end else if (fetch_stop) begin
            state_next = STATE_IDLE;
        end
    end

    // Drive the AR payload
    always @(*) begin
        arvalid_next = arvalid_reg && !m_axi_arready;
        ar_beat_next = ar_beat_reg;
        ar_len_next  = ar_len_reg;
        if (issue) begin
            arvalid_next = 1'b1;
            ar_beat_next = {group_reg, burst_start};
            ar_len_next  = burst_len;
        end
    end

    // Count buffered, outstanding and dropped beats
    always @(*) begin
        reserved_next = reserved_reg;
        outstanding_next = outstanding_reg;
        drop_next = drop_reg;
        if (issue) begin
            reserved_next = reserved_next + issue_beats;
            outstanding_next = outstanding_next + issue_beats;
        end
        if (head_free) begin
            reserved_next = reserved_next - 1'b1;
        end
        if (beat) begin
            outstanding_next = outstanding_next - 1'b1;
        end
        if (beat && !store) begin
            drop_next = drop_next - 1'b1;
        end

        // Drop every beat still owed at a start or stop
        if (flush) begin
            reserved_next = {LEVEL_W{1'b0}};
            drop_next = outstanding_next;
        end
    end

    // Track the open stream and its error report
    always @(*) begin
        open_next = open_reg;
        error_seen_next = error_seen_reg || error_beat;
        if (fetch_start) begin
            open_next = 1'b1;
            error_seen_next = 1'b0;
        end else if (fetch_stop) begin
            open_next = 1'b0;
        end
    end

    // Move the buffer pointers and the head beat
    always @(*) begin
        write_ptr_next = write_ptr_reg;
        read_ptr_next = read_ptr_reg;
        level_next = level_reg;
        head_valid_next = head_valid_reg;
        slice_index_next = slice_index_reg;
        if (store) begin
            write_ptr_next = write_ptr_reg + 1'b1;
            level_next = level_next + 1'b1;
        end
        if (head_take) begin
            slice_index_next = slice_index_reg + 1'b1;
        end
        if (head_free) begin
            read_ptr_next = read_ptr_reg + 1'b1;
            level_next = level_next - 1'b1;
            head_valid_next = 1'b0;
        end
        if (head_load) begin
            head_valid_next = 1'b1;
        end
        if (flush) begin
            write_ptr_next = {PTR_W{1'b0}};
            read_ptr_next = {PTR_W{1'b0}};
            level_next = {LEVEL_W{1'b0}};
            head_valid_next = 1'b0;
            slice_index_next = {SLICE_IDX_W{1'b0}};
        end
    end

    // Update control
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= STATE_IDLE;
            size_count_reg <= {SIZE_COUNT_W{1'b0}};
            first_burst_reg <= 1'b0;
            groups_left_reg <= {SIZE_GROUP_W{1'b0}};
            last_group_reg <= 1'b0;
            last_offset_reg <= {BURST_OFFSET_W{1'b0}};
            trim_reg <= 1'b0;
            arvalid_reg <= 1'b0;
            rready_reg <= 1'b0;
            reserved_reg <= {LEVEL_W{1'b0}};
            outstanding_reg <= {LEVEL_W{1'b0}};
            drop_reg <= {LEVEL_W{1'b0}};
            idle_reg <= 1'b1;
            open_reg <= 1'b0;
            error_seen_reg <= 1'b0;
            write_ptr_reg <= {PTR_W{1'b0}};
            read_ptr_reg <= {PTR_W{1'b0}};
            level_reg <= {LEVEL_W{1'b0}};
            head_valid_reg <= 1'b0;
            slice_index_reg <= {SLICE_IDX_W{1'b0}};
        end else begin
            state_reg <= state_next;
            size_count_reg <= size_count_next;
            first_burst_reg <= first_burst_next;
            groups_left_reg <= groups_left_next;
            last_group_reg <= last_group_next;
            last_offset_reg <= last_offset_next;
            trim_reg <= trim_next;
            arvalid_reg <= arvalid_next;
            rready_reg <= 1'b1;
            reserved_reg <= reserved_next;
            outstanding_reg <= outstanding_next;
            drop_reg <= drop_next;
            idle_reg <= (outstanding_next == 0);
            open_reg <= open_next;
            error_seen_reg <= error_seen_next;
            write_ptr_reg <= write_ptr_next;
            read_ptr_reg <= read_ptr_next;
            level_reg <= level_next;
            head_valid_reg <= head_valid_next;
            slice_index_reg <= slice_index_next;
        end
    end

    // Update the multiplier, group and AR payload
    always @(posedge clk) begin
        size_high_reg <= size_high_next;
        size_low_reg <= size_low_next;
        group_reg <= group_next;
        first_offset_reg <= first_offset_next;
        ar_beat_reg <= ar_beat_next;
        ar_len_reg <= ar_len_next;
    end

    // Store beats
    always @(posedge clk) begin
        if (store) begin
            buffer_reg[write_ptr_reg] <= m_axi_rdata;
        end
    end

    // Load the head beat
    always @(posedge clk) begin
        if (!rst_n) begin
            head_reg <= {DATA_W{1'b0}};
        end else if (head_load) begin
            head_reg <= buffer_reg[load_ptr];
        end
    end

    assign slice = head_reg[slice_index_reg*CHANNELS+:CHANNELS];
    assign stream_ready = head_valid_next;
    assign fetch_error = error_beat && open_reg && !error_seen_reg;
    assign idle = idle_reg;
    assign m_axi_arid = `CPO_BIST_AXI_ID;
    assign m_axi_araddr = {ar_beat_reg, {BYTE_OFFSET_W{1'b0}}};
    assign m_axi_arlen = {{(`CPO_BIST_LEN_W - BURST_OFFSET_W) {1'b0}}, ar_len_reg};
    assign m_axi_arsize = AXI_SIZE_16;
    assign m_axi_arburst = AXI_BURST_INCR;
    assign m_axi_arlock = 1'b0;
    assign m_axi_arcache = `CPO_BIST_ARCACHE;
    assign m_axi_arprot = `CPO_BIST_ARPROT;
    assign m_axi_arvalid = arvalid_reg;
    assign m_axi_rready = rready_reg;

endmodule
