// BIST response

`include "cpo_bist_defs.vh"

module cpo_bist_resp (
    input wire clk,
    input wire rst_n,

    // Active settings
    input wire [`CPO_BIST_CHAINS-1:0] act_mask,

    // Control
    input wire test_start,
    input wire misr_clear,
    input wire strobe,
    input wire misr_en,
    input wire chain_check,

    // Entry register of the core under test
    input wire [`CPO_BIST_CHAINS-1:0] scan_out,

    // Results
    output wire [`CPO_BIST_STATE_W-1:0] signature,
    output wire chain_fail,
    output wire [`CPO_BIST_CHAIN_IDX_W-1:0] fail_first,
    output wire [`CPO_BIST_CHAIN_CNT_W-1:0] fail_count
);

    localparam STATE_W = `CPO_BIST_STATE_W;
    localparam CHAINS = `CPO_BIST_CHAINS;
    localparam IDX_W = `CPO_BIST_CHAIN_IDX_W;
    localparam CNT_W = `CPO_BIST_CHAIN_CNT_W;

    // Feedback taps of x^64 + x^63 + x^61 + x^60 + 1
    localparam [STATE_W-1:0] FEEDBACK_TAPS = 64'hD800_0000_0000_0000;

    // Groups of the failing-chain vector for the first pipeline stage
    localparam GROUP_W = 8;
    localparam GROUPS = CHAINS / GROUP_W;
    localparam GROUP_IDX_W = 3;
    localparam GROUP_CNT_W = 4;

    reg [STATE_W-1:0] misr_reg;
    reg [STATE_W-1:0] misr_next;
    reg [CHAINS-1:0] history_reg;
    reg [CHAINS-1:0] history_old_reg;
    reg check_reg;
    reg [CHAINS-1:0] fail_reg;
    reg [GROUPS-1:0] group_any_reg;
    reg [GROUPS*GROUP_IDX_W-1:0] group_first_reg;
    reg [GROUPS*GROUP_CNT_W-1:0] group_count_reg;
    reg chain_fail_reg;
    reg [IDX_W-1:0] first_reg;
    reg [CNT_W-1:0] count_reg;

    wire [CHAINS-1:0] masked_out;
    wire feedback;
    wire [CHAINS-1:0] mismatch;
    wire [CHAINS-1:0] fail_next;
    reg [GROUPS-1:0] group_any_next;
    reg [GROUPS*GROUP_IDX_W-1:0] group_first_next;
    reg [GROUPS*GROUP_CNT_W-1:0] group_count_next;
    reg [IDX_W-1:0] first_next;
    wire [GROUP_CNT_W:0] pair_count[0:3];
    wire [GROUP_CNT_W+1:0] quad_count[0:1];
    wire [CNT_W-1:0] count_next;
    reg found;
    integer group;
    integer bit_index;

    // Mask the chains
    assign masked_out = scan_out & ~act_mask;

    // Fold the response into the MISR
    assign feedback   = ^(misr_reg & FEEDBACK_TAPS);

    always @(*) begin
        misr_next = misr_reg;
        if (test_start || misr_clear) begin
            misr_next = {STATE_W{1'b0}};
        end else if (strobe && misr_en) begin
            misr_next = {misr_reg[STATE_W-2:0], feedback} ^ masked_out;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            misr_reg <= {STATE_W{1'b0}};
        end else begin
            misr_reg <= misr_next;
        end
    end

    // Keep the last two strobed values of SO
    // A check looks at SO in the cycle after its strobe, because SO takes the
    // checked value only at the closing edge of that strobe.
    always @(posedge clk) begin
        if (!rst_n) begin
            history_reg <= {CHAINS{1'b0}};
            history_old_reg <= {CHAINS{1'b0}};
            check_reg <= 1'b0;
        end else if (test_start) begin
            history_reg <= {CHAINS{1'b0}};
            history_old_reg <= {CHAINS{1'b0}};
            check_reg <= 1'b0;
        end else begin
            check_reg <= strobe && chain_check;
            if (strobe) begin
                history_reg <= scan_out;
                history_old_reg <= history_reg;
            end
        end
    end

    // Flag every unmasked chain that failed to invert
    assign mismatch  = ~(scan_out ^ history_old_reg) & ~act_mask & {CHAINS{check_reg}};
    assign fail_next = fail_reg | mismatch;

    // Count and encode each group of eight chains
    always @(*) begin
        group_any_next   = {GROUPS{1'b0}};
        group_first_next = {(GROUPS * GROUP_IDX_W) {1'b0}};
        group_count_next = {(GROUPS * GROUP_CNT_W) {1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
            for (bit_index = GROUP_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
                if (fail_next[group*GROUP_W+bit_index]) begin
                    group_any_next[group] = 1'b1;
                    group_first_next[group*GROUP_IDX_W+:GROUP_IDX_W] = bit_index[GROUP_IDX_W-1:0];
                    group_count_next[group*GROUP_CNT_W+:GROUP_CNT_W] =
                        group_count_next[group*GROUP_CNT_W+:GROUP_CNT_W] + 1'b1;
                end
            end
        end
    end

    // Pick the lowest failing group
    always @(*) begin
        first_next = {IDX_W{1'b0}};
        found = 1'b0;
        for (group = 0; group < GROUPS; group = group + 1) begin
            if (group_any_reg[group] && !found) begin
                found = 1'b1;
                first_next = {
                    group[IDX_W-GROUP_IDX_W-1:0], group_first_reg[group*GROUP_IDX_W+:GROUP_IDX_W]
                };
            end
        end
    end

    // Add the group counts as a tree
    assign pair_count[0] = group_count_reg[0*GROUP_CNT_W+:GROUP_CNT_W] +
        group_count_reg[1*GROUP_CNT_W+:GROUP_CNT_W];
    assign pair_count[1] = group_count_reg[2*GROUP_CNT_W+:GROUP_CNT_W] +
        group_count_reg[3*GROUP_CNT_W+:GROUP_CNT_W];
    assign pair_count[2] = group_count_reg[4*GROUP_CNT_W+:GROUP_CNT_W] +
        group_count_reg[5*GROUP_CNT_W+:GROUP_CNT_W];
    assign pair_count[3] = group_count_reg[6*GROUP_CNT_W+:GROUP_CNT_W] +
        group_count_reg[7*GROUP_CNT_W+:GROUP_CNT_W];
    assign quad_count[0] = pair_count[0] + pair_count[1];
    assign quad_count[1] = pair_count[2] + pair_count[3];
    assign count_next = quad_count[0] + quad_count[1];

    always @(posedge clk) begin
        if (!rst_n || test_start) begin
            fail_reg <= {CHAINS{1'b0}};
            group_any_reg <= {GROUPS{1'b0}};
            group_first_reg <= {(GROUPS * GROUP_IDX_W) {1'b0}};
            group_count_reg <= {(GROUPS * GROUP_CNT_W) {1'b0}};
            chain_fail_reg <= 1'b0;
            first_reg <= {IDX_W{1'b0}};
            count_reg <= {CNT_W{1'b0}};
        end else begin
            fail_reg <= fail_next;
            group_any_reg <= group_any_next;
            group_first_reg <= group_first_next;
            group_count_reg <= group_count_next;
            chain_fail_reg <= |fail_next;
            first_reg <= first_next;
            count_reg <= count_next;
        end
    end

    assign signature  = misr_reg;
    assign chain_fail = chain_fail_reg;
    assign fail_first = first_reg;
    assign fail_count = count_reg;

endmodule
