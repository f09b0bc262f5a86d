// Lockstep comparator

`include "cpo_defs.vh"

module cpo_cmp (
    input wire clk,
    input wire rst_n,
    input wire cmp_arm,
    input wire [`CPO_SKEW_W-1:0] cfg_skew,
    input wire pri_awvalid,
    input wire [`CPO_AXI_A_W-1:0] pri_aw,
    input wire pri_wvalid,
    input wire [`CPO_AXI_WD_W-1:0] pri_w,
    input wire pri_arvalid,
    input wire [`CPO_AXI_A_W-1:0] pri_ar,
    input wire pri_bready,
    input wire pri_rready,
    input wire pri_drain_ack,
    input wire pri_flush_ack,
    input wire pri_ret_valid,
    input wire [`CPO_SIG_W-1:0] pri_ret_sig,
    input wire chk_awvalid,
    input wire [`CPO_AXI_A_W-1:0] chk_aw,
    input wire chk_wvalid,
    input wire [`CPO_AXI_WD_W-1:0] chk_w,
    input wire chk_arvalid,
    input wire [`CPO_AXI_A_W-1:0] chk_ar,
    input wire chk_bready,
    input wire chk_rready,
    input wire chk_drain_ack,
    input wire chk_flush_ack,
    input wire chk_ret_valid,
    input wire [`CPO_SIG_W-1:0] chk_ret_sig,
    output wire cmp_mismatch,
    output wire [`CPO_LANES-1:0] cmp_lanes,
    output wire cmp_selftest_fail,
    output wire cmp_selftest_event
);

    // Reduction chunks
    localparam CHUNK_W = 32;
    localparam CHUNK_SHIFT = $clog2(CHUNK_W);
    localparam A_W = `CPO_AXI_A_W;
    localparam WD_W = `CPO_AXI_WD_W;
    localparam SIG_W = `CPO_SIG_W;
    localparam A_CHUNKS = (A_W + CHUNK_W - 1) / CHUNK_W;
    localparam WD_CHUNKS = (WD_W + CHUNK_W - 1) / CHUNK_W;
    localparam SIG_CHUNKS = (SIG_W + CHUNK_W - 1) / CHUNK_W;
    localparam A_PAD_W = A_CHUNKS * CHUNK_W;
    localparam WD_PAD_W = WD_CHUNKS * CHUNK_W;
    localparam SIG_PAD_W = SIG_CHUNKS * CHUNK_W;

    // Self-test lanes and bit positions
    localparam TEST_LANES = 4;
    localparam TURN_W = 2;
    localparam TEST_AW = 0;
    localparam TEST_W = 1;
    localparam TEST_AR = 2;
    localparam TEST_RET = 3;
    localparam A_BIT_W = $clog2(A_W);
    localparam WD_BIT_W = $clog2(WD_W);
    localparam SIG_BIT_W = $clog2(SIG_W);
    localparam [31:0] A_LAST = A_W - 1;
    localparam [31:0] WD_LAST = WD_W - 1;
    localparam [31:0] SIG_LAST = SIG_W - 1;
    localparam [A_BIT_W-1:0] A_LAST_BIT = A_LAST[A_BIT_W-1:0];
    localparam [WD_BIT_W-1:0] WD_LAST_BIT = WD_LAST[WD_BIT_W-1:0];
    localparam [SIG_BIT_W-1:0] SIG_LAST_BIT = SIG_LAST[SIG_BIT_W-1:0];
    localparam [A_CHUNKS-1:0] A_CHUNK_ONE = 1;
    localparam [WD_CHUNKS-1:0] WD_CHUNK_ONE = 1;
    localparam [SIG_CHUNKS-1:0] SIG_CHUNK_ONE = 1;

    // Control lanes, one bit each
    localparam CTRL_LANES = 7;
    localparam CTRL_AWVALID = 0;
    localparam CTRL_WVALID = 1;
    localparam CTRL_ARVALID = 2;
    localparam CTRL_BREADY = 3;
    localparam CTRL_RREADY = 4;
    localparam CTRL_DRAIN_ACK = 5;
    localparam CTRL_FLUSH_ACK = 6;

    // Skew wait after a release
    reg [`CPO_SKEW_W-1:0] start_wait_reg;
    reg started_reg;
    wire cmp_enable;

    // Stage 1 state
    reg enable_s1_reg;
    reg [A_CHUNKS-1:0] aw_part_reg;
    reg [WD_CHUNKS-1:0] w_part_reg;
    reg [A_CHUNKS-1:0] ar_part_reg;
    reg [SIG_CHUNKS-1:0] sig_part_reg;
    reg ret_valid_diff_reg;
    reg [CTRL_LANES-1:0] ctrl_diff_reg;
    reg [TEST_LANES-1:0] inject_reg;

    // Self-test rotation
    reg [TURN_W-1:0] turn_reg;
    reg [TURN_W-1:0] turn_next;
    reg [A_BIT_W-1:0] aw_bit_reg;
    reg [WD_BIT_W-1:0] w_bit_reg;
    reg [A_BIT_W-1:0] ar_bit_reg;
    reg [SIG_BIT_W-1:0] sig_bit_reg;

    // Stage 2 state
    reg mismatch_reg;
    reg [`CPO_LANES-1:0] lanes_reg;
    reg fired_reg;
    reg selftest_fail_reg;
    reg selftest_event_reg;

    wire [TEST_LANES-1:0] lane_idle;
    reg [TEST_LANES-1:0] idle_rotated;
    reg [TURN_W-1:0] pick_offset;
    wire [TURN_W-1:0] pick_lane;
    wire inject_any;
    wire [TEST_LANES-1:0] inject_onehot;

    wire aw_check;
    wire w_check;
    wire ar_check;
    wire ret_check;
    wire [A_W-1:0] aw_diff;
    wire [WD_W-1:0] w_diff;
    wire [A_W-1:0] ar_diff;
    wire [SIG_W-1:0] sig_diff;
    wire [A_PAD_W-1:0] aw_diff_pad;
    wire [WD_PAD_W-1:0] w_diff_pad;
    wire [A_PAD_W-1:0] ar_diff_pad;
    wire [SIG_PAD_W-1:0] sig_diff_pad;
    wire [A_CHUNKS-1:0] aw_seen;
    wire [WD_CHUNKS-1:0] w_seen;
    wire [A_CHUNKS-1:0] ar_seen;
    wire [SIG_CHUNKS-1:0] sig_seen;
    wire [A_CHUNKS-1:0] aw_test;
    wire [WD_CHUNKS-1:0] w_test;
    wire [A_CHUNKS-1:0] ar_test;
    wire [SIG_CHUNKS-1:0] sig_test;
    wire [A_CHUNKS-1:0] aw_part;
    wire [WD_CHUNKS-1:0] w_part;
    wire [A_CHUNKS-1:0] ar_part;
    wire [SIG_CHUNKS-1:0] sig_part;
    wire [CTRL_LANES-1:0] ctrl_diff;

    wire [TEST_LANES-1:0] observed;
    wire [TEST_LANES-1:0] missed;
    reg [`CPO_LANES-1:0] lane_raw;
    reg [`CPO_LANES-1:0] lane_mask;
    reg [`CPO_LANES-1:0] missed_lanes;
    wire [`CPO_LANES-1:0] lane_flags;
    wire [`CPO_LANES-1:0] lanes_next;
    wire mismatch_next;
    wire fired_next;
    wire selftest_miss;

    // Wait out the skew after the release
    // Hold the compare off for skew cycles after the arm rises, because until then the delay
    // line still carries the primary's drained cycles, whose outputs the core contract leaves free.
    always @(posedge clk) begin
        if (!rst_n || !cmp_arm) begin
            start_wait_reg <= cfg_skew;
            started_reg <= 1'b0;
        end else if (!started_reg) begin
            start_wait_reg <= start_wait_reg - 1'b1;
            started_reg <= (start_wait_reg <= `CPO_SKEW_W'd1);
        end
    end

    assign cmp_enable = cmp_arm && started_reg;

    // Find payload lanes idle on both sides
    assign lane_idle[TEST_AW] = !pri_awvalid && !chk_awvalid;
    assign lane_idle[TEST_W] = !pri_wvalid && !chk_wvalid;
    assign lane_idle[TEST_AR] = !pri_arvalid && !chk_arvalid;
    assign lane_idle[TEST_RET] = !pri_ret_valid && !chk_ret_valid;

    // Pick the first idle lane at or after the turn pointer
    always @* begin
        case (turn_reg)
            2'd0: idle_rotated = lane_idle;
            2'd1: idle_rotated = {lane_idle[0], lane_idle[3:1]};
            2'd2: idle_rotated = {lane_idle[1:0], lane_idle[3:2]};
            default: idle_rotated = {lane_idle[2:0], lane_idle[3]};
        endcase
    end

    always @* begin
        if (idle_rotated[0]) begin
            pick_offset = 2'd0;
        end else if (idle_rotated[1]) begin
            pick_offset = 2'd1;
        end else if (idle_rotated[2]) begin
            pick_offset = 2'd2;
        end else if (idle_rotated[3]) begin
            pick_offset = 2'd3;
        end else begin
            pick_offset = 2'd0;
        end
    end

    assign pick_lane = turn_reg + pick_offset;
    assign inject_any = cmp_enable && (|lane_idle);
    assign inject_onehot = inject_any ? ({{(TEST_LANES - 1) {1'b0}}, 1'b1} << pick_lane) :
        {TEST_LANES{1'b0}};

    always @* begin
        turn_next = turn_reg;
        if (inject_any) begin
            turn_next = pick_lane + 1'b1;
        end
    end

    // Compare payloads while either side is valid
    assign aw_check = pri_awvalid || chk_awvalid;
    assign w_check = pri_wvalid || chk_wvalid;
    assign ar_check = pri_arvalid || chk_arvalid;
    assign ret_check = pri_ret_valid || chk_ret_valid;

    assign aw_diff = (pri_aw ^ chk_aw) & {A_W{aw_check}};
    assign w_diff = (pri_w ^ chk_w) & {WD_W{w_check}};
    assign ar_diff = (pri_ar ^ chk_ar) & {A_W{ar_check}};
    assign sig_diff = (pri_ret_sig ^ chk_ret_sig) & {SIG_W{ret_check}};

    assign aw_diff_pad = {{(A_PAD_W - A_W) {1'b0}}, aw_diff};
    assign w_diff_pad = {{(WD_PAD_W - WD_W) {1'b0}}, w_diff};
    assign ar_diff_pad = {{(A_PAD_W - A_W) {1'b0}}, ar_diff};
    assign sig_diff_pad = sig_diff;

    // Reduce each payload in 32-bit chunks
    genvar chunk;
    generate
        for (chunk = 0; chunk < A_CHUNKS; chunk = chunk + 1) begin : g_a_chunk
            assign aw_seen[chunk] = |aw_diff_pad[chunk*CHUNK_W+:CHUNK_W];
            assign ar_seen[chunk] = |ar_diff_pad[chunk*CHUNK_W+:CHUNK_W];
        end
        for (chunk = 0; chunk < WD_CHUNKS; chunk = chunk + 1) begin : g_wd_chunk
            assign w_seen[chunk] = |w_diff_pad[chunk*CHUNK_W+:CHUNK_W];
        end
        for (chunk = 0; chunk < SIG_CHUNKS; chunk = chunk + 1) begin : g_sig_chunk
            assign sig_seen[chunk] = |sig_diff_pad[chunk*CHUNK_W+:CHUNK_W];
        end
    endgenerate

    // Compare zero against a one-hot word in the injected lane
    // The test word does not depend on the idle payloads, which may hold anything. Its
    // chunk flags follow from the flipped bit alone, so the late injection only selects.
    assign aw_test = A_CHUNK_ONE << (aw_bit_reg >> CHUNK_SHIFT);
    assign w_test = WD_CHUNK_ONE << (w_bit_reg >> CHUNK_SHIFT);
    assign ar_test = A_CHUNK_ONE << (ar_bit_reg >> CHUNK_SHIFT);
    assign sig_test = SIG_CHUNK_ONE << (sig_bit_reg >> CHUNK_SHIFT);

    assign aw_part = inject_onehot[TEST_AW] ? aw_test : aw_seen;
    assign w_part = inject_onehot[TEST_W] ? w_test : w_seen;
    assign ar_part = inject_onehot[TEST_AR] ? ar_test : ar_seen;
    assign sig_part = inject_onehot[TEST_RET] ? sig_test : sig_seen;

    // Compare valid, ready and acknowledge bits every cycle
    assign ctrl_diff[CTRL_AWVALID] = pri_awvalid ^ chk_awvalid;
    assign ctrl_diff[CTRL_WVALID] = pri_wvalid ^ chk_wvalid;
    assign ctrl_diff[CTRL_ARVALID] = pri_arvalid ^ chk_arvalid;
    assign ctrl_diff[CTRL_BREADY] = pri_bready ^ chk_bready;
    assign ctrl_diff[CTRL_RREADY] = pri_rready ^ chk_rready;
    assign ctrl_diff[CTRL_DRAIN_ACK] = pri_drain_ack ^ chk_drain_ack;
    assign ctrl_diff[CTRL_FLUSH_ACK] = pri_flush_ack ^ chk_flush_ack;

    // Register stage 1
    always @(posedge clk) begin
        if (!rst_n) begin
            enable_s1_reg <= 1'b0;
            aw_part_reg <= {A_CHUNKS{1'b0}};
            w_part_reg <= {WD_CHUNKS{1'b0}};
            ar_part_reg <= {A_CHUNKS{1'b0}};
            sig_part_reg <= {SIG_CHUNKS{1'b0}};
            ret_valid_diff_reg <= 1'b0;
            ctrl_diff_reg <= {CTRL_LANES{1'b0}};
            inject_reg <= {TEST_LANES{1'b0}};
        end else begin
            enable_s1_reg <= cmp_enable;
            aw_part_reg <= aw_part;
            w_part_reg <= w_part;
            ar_part_reg <= ar_part;
            sig_part_reg <= sig_part;
            ret_valid_diff_reg <= pri_ret_valid ^ chk_ret_valid;
            ctrl_diff_reg <= ctrl_diff;
            inject_reg <= inject_onehot;
        end
    end

    // Rotate the lane and the flipped bit
    always @(posedge clk) begin
        if (!rst_n) begin
            turn_reg <= {TURN_W{1'b0}};
            aw_bit_reg <= {A_BIT_W{1'b0}};
            w_bit_reg <= {WD_BIT_W{1'b0}};
            ar_bit_reg <= {A_BIT_W{1'b0}};
            sig_bit_reg <= {SIG_BIT_W{1'b0}};
        end else begin
            turn_reg <= turn_next;
            if (inject_onehot[TEST_AW]) begin
                aw_bit_reg <= (aw_bit_reg == A_LAST_BIT) ? {A_BIT_W{1'b0}} : aw_bit_reg + 1'b1;
            end
            if (inject_onehot[TEST_W]) begin
                w_bit_reg <= (w_bit_reg == WD_LAST_BIT) ? {WD_BIT_W{1'b0}} : w_bit_reg + 1'b1;
            end
            if (inject_onehot[TEST_AR]) begin
                ar_bit_reg <= (ar_bit_reg == A_LAST_BIT) ? {A_BIT_W{1'b0}} : ar_bit_reg + 1'b1;
            end
            if (inject_onehot[TEST_RET]) begin
                sig_bit_reg <= (sig_bit_reg == SIG_LAST_BIT) ? {SIG_BIT_W{1'b0}} :
                    sig_bit_reg + 1'b1;
            end
        end
    end

    // Collect lane flags from the chunks
    assign observed[TEST_AW]  = |aw_part_reg;
    assign observed[TEST_W]   = |w_part_reg;
    assign observed[TEST_AR]  = |ar_part_reg;
    assign observed[TEST_RET] = |sig_part_reg;

    always @* begin
        lane_raw = {`CPO_LANES{1'b0}};
        lane_raw[`CPO_LANE_AW] = observed[TEST_AW];
        lane_raw[`CPO_LANE_W_DATA] = observed[TEST_W];
        lane_raw[`CPO_LANE_AR] = observed[TEST_AR];
        lane_raw[`CPO_LANE_AWVALID] = ctrl_diff_reg[CTRL_AWVALID];
        lane_raw[`CPO_LANE_WVALID] = ctrl_diff_reg[CTRL_WVALID];
        lane_raw[`CPO_LANE_ARVALID] = ctrl_diff_reg[CTRL_ARVALID];
        lane_raw[`CPO_LANE_BREADY] = ctrl_diff_reg[CTRL_BREADY];
        lane_raw[`CPO_LANE_RREADY] = ctrl_diff_reg[CTRL_RREADY];
        lane_raw[`CPO_LANE_DRAIN_ACK] = ctrl_diff_reg[CTRL_DRAIN_ACK];
        lane_raw[`CPO_LANE_FLUSH_ACK] = ctrl_diff_reg[CTRL_FLUSH_ACK];
        lane_raw[`CPO_LANE_RETIRE] = observed[TEST_RET] || ret_valid_diff_reg;
    end

    // Mask the injected lane alone
    always @* begin
        lane_mask = {`CPO_LANES{1'b0}};
        lane_mask[`CPO_LANE_AW] = inject_reg[TEST_AW];
        lane_mask[`CPO_LANE_W_DATA] = inject_reg[TEST_W];
        lane_mask[`CPO_LANE_AR] = inject_reg[TEST_AR];
        lane_mask[`CPO_LANE_RETIRE] = inject_reg[TEST_RET];
    end

    assign lane_flags = lane_raw & ~lane_mask;

    // Check that every injection was seen
    assign missed = inject_reg & ~observed;
    assign selftest_miss = |missed;

    always @* begin
        missed_lanes = {`CPO_LANES{1'b0}};
        missed_lanes[`CPO_LANE_AW] = missed[TEST_AW];
        missed_lanes[`CPO_LANE_W_DATA] = missed[TEST_W];
        missed_lanes[`CPO_LANE_AR] = missed[TEST_AR];
        missed_lanes[`CPO_LANE_RETIRE] = missed[TEST_RET];
        missed_lanes[`CPO_LANE_SELFTEST] = selftest_miss;
    end

    // Flag once per enable period
    assign lanes_next = enable_s1_reg ? (lane_flags | missed_lanes) : {`CPO_LANES{1'b0}};
    assign mismatch_next = enable_s1_reg && cmp_enable && !fired_reg && (|lane_flags);
    assign fired_next = cmp_enable && (fired_reg || mismatch_next);

    // Register stage 2
    always @(posedge clk) begin
        if (!rst_n) begin
            mismatch_reg <= 1'b0;
            lanes_reg <= {`CPO_LANES{1'b0}};
            fired_reg <= 1'b0;
            selftest_fail_reg <= 1'b0;
            selftest_event_reg <= 1'b0;
        end else begin
            mismatch_reg <= mismatch_next;
            lanes_reg <= lanes_next;
            fired_reg <= fired_next;
            selftest_fail_reg <= selftest_miss;
            selftest_event_reg <= |inject_reg;
        end
    end

    assign cmp_mismatch = mismatch_reg;
    assign cmp_lanes = lanes_reg;
    assign cmp_selftest_fail = selftest_fail_reg;
    assign cmp_selftest_event = selftest_event_reg;

endmodule
