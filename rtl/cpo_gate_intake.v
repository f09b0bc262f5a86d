// Gate write intake

`include "cpo_defs.vh"

module cpo_gate_intake #(
    parameter LINES = `CPO_LINES
) (
    input wire clk,
    input wire rst_n,

    // Write address and data slices
    input wire aw_valid,
    output wire aw_ready,
    input wire [`CPO_FID_W-1:0] aw_id,
    input wire [`CPO_ADDR_W-1:0] aw_addr,
    // A wrap burst stays inside one line, so only the low bits of its length matter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CPO_LEN_W-1:0] aw_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`CPO_SIZE_W-1:0] aw_size,
    input wire [`CPO_BURST_W-1:0] aw_burst,
    input wire [`CPO_CACHE_W-1:0] aw_cache,
    input wire [`CPO_PROT_W-1:0] aw_prot,
    input wire aw_refuse,
    input wire aw_device,
    input wire aw_same_line,
    input wire w_valid,
    output wire w_ready,
    input wire [`CPO_DATA_W-1:0] w_data,
    input wire [`CPO_STRB_W-1:0] w_strb,
    input wire w_last,

    // Line FIFO
    input wire enable,
    input wire aw_drop,
    input wire commit_now,
    input wire discard_now,
    input wire full,
    input wire [$clog2(LINES)-1:0] tail_index,
    output wire alloc,
    output wire [`CPO_TAG_W-1:0] alloc_tag,
    output wire alloc_device,
    output wire busy,
    output wire prot_error,

    // Array writes
    output wire ram_wr_en,
    output wire [$clog2(LINES)-1:0] ram_wr_index,
    output wire [`CPO_LINE_BITS-1:0] data_wr_data,
    output wire [`CPO_LINE_BITS-1:0] data_wr_mask,
    output wire [`CPO_LINE_BYTES-1:0] valid_wr_data,
    output wire [`CPO_LINE_BYTES-1:0] valid_wr_mask,
    output wire attr_wr_en,
    output wire [`CPO_TAG_W+`CPO_PROT_W+`CPO_CACHE_W+7+`CPO_SIZE_W+`CPO_BURST_W+`CPO_FID_W-1:0]
        attr_wr_data,

    // Write responses
    output wire [`CPO_FID_W-1:0] b_id,
    output wire [`CPO_RESP_W-1:0] b_resp,
    output wire b_valid,
    input wire b_ready
);

    localparam IDX_W = $clog2(LINES);
    localparam ATTR_W = `CPO_TAG_W + `CPO_PROT_W + `CPO_CACHE_W + 7 + `CPO_SIZE_W + `CPO_BURST_W +
        `CPO_FID_W;
    localparam B_DEPTH = 8;
    localparam B_LEVEL_W = $clog2(B_DEPTH + 1);
    localparam [B_LEVEL_W-1:0] B_LAST_FREE = B_DEPTH - 1;

    // Track the beat address within the line
    reg first_beat_reg;
    reg [5:0] offset_reg;
    reg [5:0] offset_next;
    reg [5:0] size_mask;
    reg [5:0] wrap_mask;
    wire [5:0] beat_offset;
    wire [1:0] beat_chunk;

    assign beat_offset = first_beat_reg ? aw_addr[5:0] : offset_reg;
    assign beat_chunk  = beat_offset[5:4];

    always @(*) begin
        size_mask = (6'd1 << aw_size) - 6'd1;
        wrap_mask = ((aw_len[5:0] + 6'd1) << aw_size) - 6'd1;
        case (aw_burst)
            `CPO_BURST_FIXED: offset_next = beat_offset;
            `CPO_BURST_WRAP:
            offset_next = (beat_offset & ~wrap_mask) |
                (((beat_offset & ~size_mask) + size_mask + 6'd1) & wrap_mask);
            default: offset_next = (beat_offset & ~size_mask) + size_mask + 6'd1;
        endcase
    end

    // Remember the youngest line
    // A first beat takes its line test from the flag that came with the burst, and a later beat
    // that is stored always has the youngest line's address and attributes.
    reg youngest_valid_reg;
    reg youngest_device_reg;
    reg [IDX_W-1:0] youngest_index_reg;
    wire [`CPO_TAG_W-1:0] beat_tag;
    wire merge;

    assign beat_tag = aw_addr[`CPO_ADDR_W-1:6];
    assign merge = youngest_valid_reg && !youngest_device_reg && !aw_device && !commit_now &&
        (aw_same_line || !first_beat_reg);

    // Merge or allocate
    reg i2_valid_reg;
    reg i2_store_reg;
    reg i2_alloc_reg;
    reg i2_last_reg;
    reg [IDX_W-1:0] i2_index_reg;
    reg [1:0] i2_chunk_reg;
    reg [`CPO_DATA_W-1:0] i2_data_reg;
    reg [`CPO_STRB_W-1:0] i2_strb_reg;
    reg [`CPO_FID_W-1:0] i2_id_reg;
    reg [`CPO_RESP_W-1:0] i2_resp_reg;
    reg [ATTR_W-1:0] i2_attr_reg;
    wire [B_LEVEL_W-1:0] b_level;
    wire b_room;
    wire b_last_pending;
    wire b_push_ready;
    wire store;
    wire beat_go;

    // A last beat needs a response slot, counting the one the array stage may take
    assign b_room = !w_last || (b_last_pending ? (b_level < B_LAST_FREE) : b_push_ready);
    assign b_last_pending = i2_valid_reg && i2_last_reg;
    assign store = !aw_drop && !aw_refuse;
    assign beat_go = enable && aw_valid && w_valid && !discard_now && b_room &&
        (!store || merge || !full);
    assign alloc = beat_go && store && !merge;
    assign alloc_tag = beat_tag;
    assign alloc_device = aw_device;
    assign w_ready = beat_go;
    assign aw_ready = beat_go && w_last;
    assign prot_error = beat_go && w_last && aw_refuse;

    always @(posedge clk) begin
        if (!rst_n) begin
            first_beat_reg <= 1'b1;
            offset_reg <= 6'd0;
        end else if (beat_go) begin
            first_beat_reg <= w_last;
            offset_reg <= offset_next;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            youngest_valid_reg  <= 1'b0;
            youngest_device_reg <= 1'b0;
            youngest_index_reg  <= {IDX_W{1'b0}};
        end else if (alloc) begin
            youngest_valid_reg  <= 1'b1;
            youngest_device_reg <= aw_device;
            youngest_index_reg  <= tail_index;
        end else if (commit_now || discard_now) begin
            youngest_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            i2_valid_reg <= 1'b0;
            i2_store_reg <= 1'b0;
            i2_alloc_reg <= 1'b0;
            i2_last_reg  <= 1'b0;
        end else begin
            i2_valid_reg <= beat_go;
            i2_store_reg <= beat_go && store;
            i2_alloc_reg <= alloc;
            i2_last_reg  <= w_last;
        end
    end

    always @(posedge clk) begin
        if (beat_go) begin
            i2_index_reg <= merge ? youngest_index_reg : tail_index;
            i2_chunk_reg <= beat_chunk;
            i2_data_reg <= w_data;
            i2_strb_reg <= w_strb;
            i2_id_reg <= aw_id;
            i2_resp_reg <= aw_refuse ? `CPO_RESP_SLVERR : `CPO_RESP_OKAY;
            i2_attr_reg <= {
                beat_tag, aw_prot, aw_cache, aw_device, aw_addr[5:0], aw_size, aw_burst, aw_id
            };
        end
    end

    // Write the arrays one stage later
    genvar chunk;
    genvar lane;
    generate
        for (chunk = 0; chunk < `CPO_BEATS_PER_LINE; chunk = chunk + 1) begin : g_chunk
            for (lane = 0; lane < `CPO_STRB_W; lane = lane + 1) begin : g_lane
                wire byte_hit = i2_strb_reg[lane] && (i2_chunk_reg == chunk);

                assign data_wr_mask[(chunk*`CPO_STRB_W+lane)*8+:8] = {8{byte_hit}};
                assign valid_wr_data[chunk*`CPO_STRB_W+lane] = byte_hit;
                assign valid_wr_mask[chunk*`CPO_STRB_W+lane] = byte_hit || i2_alloc_reg;
            end
            assign data_wr_data[chunk*`CPO_DATA_W+:`CPO_DATA_W] = i2_data_reg;
        end
    endgenerate

    assign ram_wr_en = i2_valid_reg && i2_store_reg;
    assign ram_wr_index = i2_index_reg;
    assign attr_wr_en = i2_valid_reg && i2_alloc_reg;
    assign attr_wr_data = i2_attr_reg;

    // Answer each burst once its last beat is written
    cpo_fifo #(
        .WIDTH(`CPO_FID_W + `CPO_RESP_W),
        .DEPTH(B_DEPTH)
    ) u_b_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(b_last_pending),
        .in_ready(b_push_ready),
        .in_data({i2_id_reg, i2_resp_reg}),
        .out_valid(b_valid),
        .out_ready(b_ready),
        .out_data({b_id, b_resp}),
        .level(b_level)
    );

    assign busy = i2_valid_reg || !first_beat_reg || aw_valid || b_valid;

endmodule
