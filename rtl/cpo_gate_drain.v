// Gate drain to the fabric

`include "cpo_defs.vh"

module cpo_gate_drain #(
    parameter LINES = `CPO_LINES
) (
    input wire clk,
    input wire rst_n,

    // Line FIFO
    input wire [$clog2(LINES):0] commit_ptr,
    output wire [$clog2(LINES):0] ack_ptr,
    output wire busy,

    // Array reads
    output wire rd_en,
    output wire [$clog2(LINES)-1:0] rd_index,
    input wire [`CPO_LINE_BITS-1:0] rd_data,
    input wire [`CPO_LINE_BYTES-1:0] rd_valid,
    input wire [`CPO_TAG_W+`CPO_PROT_W+`CPO_CACHE_W+7+`CPO_SIZE_W+`CPO_BURST_W+`CPO_FID_W-1:0]
        rd_attr,

    // Fabric writes
    output wire [`CPO_FID_W-1:0] m_axi_awid,
    output wire [`CPO_ADDR_W-1:0] m_axi_awaddr,
    output wire [`CPO_LEN_W-1:0] m_axi_awlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_awsize,
    output wire [`CPO_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_awcache,
    output wire [`CPO_PROT_W-1:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`CPO_DATA_W-1:0] m_axi_wdata,
    output wire [`CPO_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire b_valid,
    input wire b_error,
    output wire write_error
);

    localparam IDX_W = $clog2(LINES);
    localparam PTR_W = IDX_W + 1;
    localparam ATTR_W = `CPO_TAG_W + `CPO_PROT_W + `CPO_CACHE_W + 7 + `CPO_SIZE_W + `CPO_BURST_W +
        `CPO_FID_W;
    localparam ATTR_ID_LSB = 0;
    localparam ATTR_BURST_LSB = ATTR_ID_LSB + `CPO_FID_W;
    localparam ATTR_SIZE_LSB = ATTR_BURST_LSB + `CPO_BURST_W;
    localparam ATTR_OFFSET_LSB = ATTR_SIZE_LSB + `CPO_SIZE_W;
    localparam ATTR_DEVICE = ATTR_OFFSET_LSB + 6;
    localparam ATTR_CACHE_LSB = ATTR_DEVICE + 1;
    localparam ATTR_PROT_LSB = ATTR_CACHE_LSB + `CPO_CACHE_W;
    localparam ATTR_TAG_LSB = ATTR_PROT_LSB + `CPO_PROT_W;
    localparam SLOTS = 4;
    localparam [3:0] SLOT_COUNT = SLOTS;
    localparam SLOT_W = 2;
    localparam A_W = `CPO_FID_W + `CPO_ADDR_W + `CPO_LEN_W + `CPO_SIZE_W + `CPO_BURST_W + 1 +
        `CPO_CACHE_W + `CPO_PROT_W;
    localparam WD_W = `CPO_DATA_W + `CPO_STRB_W + 1;

    reg [PTR_W-1:0] read_ptr_reg;
    reg [PTR_W-1:0] ack_ptr_reg;
    reg [2:0] slot_count_reg;
    reg inflight_reg;
    reg [PTR_W-1:0] inflight_line_reg;
    reg [SLOT_W-1:0] fill_slot_reg;
    reg [SLOT_W-1:0] aw_slot_reg;
    reg [SLOT_W-1:0] w_slot_reg;
    reg [1:0] w_beat_reg;
    reg w_started_reg;
    reg device_block_reg;
    reg write_error_reg;

    reg [SLOTS-1:0] slot_valid_reg;
    reg [SLOTS-1:0] slot_aw_done_reg;
    reg [`CPO_LINE_BITS-1:0] slot_data_reg[0:SLOTS-1];
    reg [`CPO_LINE_BYTES-1:0] slot_bytes_reg[0:SLOTS-1];
    reg [ATTR_W-1:0] slot_attr_reg[0:SLOTS-1];
    reg [1:0] slot_first_reg[0:SLOTS-1];
    reg [1:0] slot_last_reg[0:SLOTS-1];
    reg [PTR_W-1:0] slot_line_reg[0:SLOTS-1];

    // Read the next committed line
    wire read_go;

    assign read_go = (read_ptr_reg != commit_ptr) &&
        ({1'b0, slot_count_reg} + {3'd0, inflight_reg} < SLOT_COUNT);
    assign rd_en = read_go;
    assign rd_index = read_ptr_reg[IDX_W-1:0];

    // Find the first and last beat with a byte
    reg [`CPO_BEATS_PER_LINE-1:0] beat_used;
    reg [1:0] first_beat;
    reg [1:0] last_beat;
    integer beat;

    always @(*) begin
        first_beat = 2'd0;
        last_beat  = 2'd0;
        for (beat = 0; beat < `CPO_BEATS_PER_LINE; beat = beat + 1) begin
            beat_used[beat] = |rd_valid[beat*`CPO_STRB_W+:`CPO_STRB_W];
        end
        for (beat = `CPO_BEATS_PER_LINE - 1; beat >= 0; beat = beat - 1) begin
            if (beat_used[beat]) begin
                first_beat = beat[1:0];
            end
        end
        for (beat = 0; beat < `CPO_BEATS_PER_LINE; beat = beat + 1) begin
            if (beat_used[beat]) begin
                last_beat = beat[1:0];
            end
        end
    end

    // Capture the line a cycle after its read
    always @(posedge clk) begin
        if (inflight_reg) begin
            slot_data_reg[fill_slot_reg]  <= rd_data;
            slot_bytes_reg[fill_slot_reg] <= rd_valid;
            slot_attr_reg[fill_slot_reg]  <= rd_attr;
            slot_first_reg[fill_slot_reg] <= first_beat;
            slot_last_reg[fill_slot_reg]  <= last_beat;
            slot_line_reg[fill_slot_reg]  <= inflight_line_reg;
        end
        if (read_go) begin
            inflight_line_reg <= read_ptr_reg;
        end
    end

    // Build the address of the head line
    wire [ATTR_W-1:0] aw_attr;
    wire aw_device;
    wire [`CPO_FID_W-1:0] aw_id;
    wire [`CPO_ADDR_W-1:0] aw_addr;
    wire [`CPO_LEN_W-1:0] aw_len;
    wire [`CPO_SIZE_W-1:0] aw_size;
    wire [`CPO_BURST_W-1:0] aw_burst;
    wire aw_want;
    wire aw_ready;
    wire aw_go;

    assign aw_attr = slot_attr_reg[aw_slot_reg];
    assign aw_device = aw_attr[ATTR_DEVICE];
    assign aw_id = aw_device ? aw_attr[ATTR_ID_LSB+:`CPO_FID_W] : `CPO_NORMAL_FID;
    assign aw_addr = aw_device ? {aw_attr[ATTR_TAG_LSB+:`CPO_TAG_W], aw_attr[ATTR_OFFSET_LSB+:6]} :
        {aw_attr[ATTR_TAG_LSB+:`CPO_TAG_W], slot_first_reg[aw_slot_reg], 4'd0};
    assign aw_len = aw_device ? {`CPO_LEN_W{1'b0}} :
        {6'd0, slot_last_reg[aw_slot_reg] - slot_first_reg[aw_slot_reg]};
    assign aw_size = aw_device ? aw_attr[ATTR_SIZE_LSB+:`CPO_SIZE_W] : `CPO_SIZE_16B;
    assign aw_burst = aw_device ? aw_attr[ATTR_BURST_LSB+:`CPO_BURST_W] : `CPO_BURST_INCR;

    // Issue a device line alone, after every older line has its response
    assign aw_want = slot_valid_reg[aw_slot_reg] && !slot_aw_done_reg[aw_slot_reg] &&
        !device_block_reg && (!aw_device || (ack_ptr_reg == slot_line_reg[aw_slot_reg]));
    assign aw_go = aw_want && aw_ready;

    cpo_axi_slice #(
        .WIDTH(A_W)
    ) u_aw_out (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(aw_want),
        .s_ready(aw_ready),
        .s_data({
            aw_id,
            aw_addr,
            aw_len,
            aw_size,
            aw_burst,
            1'b0,
            aw_attr[ATTR_CACHE_LSB+:`CPO_CACHE_W],
            aw_attr[ATTR_PROT_LSB+:`CPO_PROT_W]
        }),
        .m_valid(m_axi_awvalid),
        .m_ready(m_axi_awready),
        .m_data({
            m_axi_awid,
            m_axi_awaddr,
            m_axi_awlen,
            m_axi_awsize,
            m_axi_awburst,
            m_axi_awlock,
            m_axi_awcache,
            m_axi_awprot
        })
    );

    // Send data beats in address order
    wire [1:0] w_beat;
    wire [`CPO_LINE_BITS-1:0] w_line;
    wire [`CPO_LINE_BYTES-1:0] w_bytes;
    wire w_end;
    wire w_want;
    wire w_ready;
    wire w_go;

    assign w_beat = w_started_reg ? w_beat_reg : slot_first_reg[w_slot_reg];
    assign w_line = slot_data_reg[w_slot_reg];
    assign w_bytes = slot_bytes_reg[w_slot_reg];
    assign w_end = w_beat == slot_last_reg[w_slot_reg];
    assign w_want = slot_valid_reg[w_slot_reg] && slot_aw_done_reg[w_slot_reg];
    assign w_go = w_want && w_ready;

    wire [`CPO_DATA_W-1:0] w_beat_data [0:`CPO_BEATS_PER_LINE-1];
    wire [`CPO_STRB_W-1:0] w_beat_bytes[0:`CPO_BEATS_PER_LINE-1];

    genvar chunk;
    generate
        for (chunk = 0; chunk < `CPO_BEATS_PER_LINE; chunk = chunk + 1) begin : g_chunk
            assign w_beat_data[chunk]  = w_line[chunk*`CPO_DATA_W+:`CPO_DATA_W];
            assign w_beat_bytes[chunk] = w_bytes[chunk*`CPO_STRB_W+:`CPO_STRB_W];
        end
    endgenerate

    cpo_axi_slice #(
        .WIDTH(WD_W)
    ) u_w_out (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(w_want),
        .s_ready(w_ready),
        .s_data({w_beat_data[w_beat], w_beat_bytes[w_beat], w_end}),
        .m_valid(m_axi_wvalid),
        .m_ready(m_axi_wready),
        .m_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
    );

    // Advance slots and pointers
    wire slot_free;

    assign slot_free = w_go && w_end;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_ptr_reg <= {PTR_W{1'b0}};
            ack_ptr_reg <= {PTR_W{1'b0}};
            slot_count_reg <= 3'd0;
            inflight_reg <= 1'b0;
            fill_slot_reg <= {SLOT_W{1'b0}};
            aw_slot_reg <= {SLOT_W{1'b0}};
            w_slot_reg <= {SLOT_W{1'b0}};
            w_beat_reg <= 2'd0;
            w_started_reg <= 1'b0;
            device_block_reg <= 1'b0;
            slot_valid_reg <= {SLOTS{1'b0}};
            slot_aw_done_reg <= {SLOTS{1'b0}};
        end else begin
            inflight_reg <= read_go;
            if (read_go) begin
                read_ptr_reg <= read_ptr_reg + 1'b1;
            end
            if (inflight_reg) begin
                fill_slot_reg <= fill_slot_reg + 1'b1;
                slot_valid_reg[fill_slot_reg] <= 1'b1;
                slot_aw_done_reg[fill_slot_reg] <= 1'b0;
            end
            if (inflight_reg && !slot_free) begin
                slot_count_reg <= slot_count_reg + 3'd1;
            end else if (slot_free && !inflight_reg) begin
                slot_count_reg <= slot_count_reg - 3'd1;
            end
            if (aw_go) begin
                aw_slot_reg <= aw_slot_reg + 1'b1;
                slot_aw_done_reg[aw_slot_reg] <= 1'b1;
            end
            if (w_go) begin
                w_beat_reg <= w_beat + 2'd1;
                w_started_reg <= !w_end;
            end
            if (slot_free) begin
                w_slot_reg <= w_slot_reg + 1'b1;
                slot_valid_reg[w_slot_reg] <= 1'b0;
            end
            if (b_valid) begin
                ack_ptr_reg <= ack_ptr_reg + 1'b1;
            end
            if (aw_go) begin
                device_block_reg <= aw_device;
            end else if (b_valid) begin
                device_block_reg <= 1'b0;
            end
        end
    end

    // Count responses, which return in issue order
    always @(posedge clk) begin
        if (!rst_n) begin
            write_error_reg <= 1'b0;
        end else begin
            write_error_reg <= b_valid && b_error;
        end
    end

    assign ack_ptr = ack_ptr_reg;
    assign write_error = write_error_reg;
    assign busy = (ack_ptr_reg != read_ptr_reg) || inflight_reg;

endmodule
