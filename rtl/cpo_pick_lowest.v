// Lowest set flag

module cpo_pick_lowest #(
    parameter WIDTH = 64
) (
    input wire [WIDTH-1:0] flags,
    output wire any,
    output wire [$clog2(WIDTH)-1:0] index
);

    localparam INDEX_W = $clog2(WIDTH);
    localparam GROUP = (WIDTH >= 8) ? 8 : WIDTH;
    localparam GROUPS = (WIDTH + GROUP - 1) / GROUP;
    localparam GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;
    localparam PADDED = GROUPS * GROUP;

    wire [PADDED-1:0] padded_flags;
    wire [GROUPS-1:0] group_any;

    reg [INDEX_W-1:0] group_base;
    reg [GROUP_W-1:0] member_index;
    reg [GROUP-1:0] group_flags;
    reg [INDEX_W-1:0] pick;

    integer scan;

    generate
        if (PADDED > WIDTH) begin : g_pad
            assign padded_flags = {{(PADDED - WIDTH) {1'b0}}, flags};
        end else begin : g_exact
            assign padded_flags = flags;
        end
    endgenerate

    // Reduce each group of eight
    genvar group;
    generate
        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
            assign group_any[group] = |padded_flags[group*GROUP+:GROUP];
        end
    endgenerate

    // Pick the first group, then the first flag in it
    // Two short priority chains replace one chain across every flag.
    always @* begin
        group_base = {INDEX_W{1'b0}};
        for (scan = GROUPS - 1; scan >= 0; scan = scan - 1) begin
            if (group_any[scan]) begin
                group_base = scan[INDEX_W-1:0] << GROUP_W;
            end
        end

        group_flags  = padded_flags[group_base+:GROUP];
        member_index = {GROUP_W{1'b0}};
        for (scan = GROUP - 1; scan >= 0; scan = scan - 1) begin
            if (group_flags[scan]) begin
                member_index = scan[GROUP_W-1:0];
            end
        end

        pick = group_base | {{(INDEX_W - GROUP_W) {1'b0}}, member_index};
    end

    assign any   = |group_any;
    assign index = pick;

endmodule
