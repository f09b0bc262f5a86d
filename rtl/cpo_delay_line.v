// Skew delay line

`include "cpo_defs.vh"

module cpo_delay_line #(
    parameter WIDTH = 8,
    parameter DEPTH = `CPO_SKEW_MAX
) (
    input wire clk,
    input wire rst_n,
    input wire record,
    input wire [`CPO_SKEW_W-1:0] skew,
    input wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

    localparam PTR_W = $clog2(DEPTH);
    localparam FILL_W = $clog2(DEPTH + 1);
    localparam integer LAST_INDEX = DEPTH - 1;
    localparam integer START_INDEX = DEPTH + 1;
    localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
    localparam [PTR_W-1:0] START_BASE = START_INDEX[PTR_W-1:0];
    localparam [FILL_W-1:0] FULL_FILL = DEPTH;

    reg [PTR_W-1:0] wr_ptr_reg;
    reg [PTR_W-1:0] wr_ptr_next;
    reg [PTR_W-1:0] rd_ptr_reg;
    reg [PTR_W-1:0] rd_ptr_next;
    reg [FILL_W-1:0] fill_reg;
    reg [FILL_W-1:0] fill_next;
    reg [WIDTH-1:0] bypass_reg;

    wire skew_one;
    wire filled;
    wire [PTR_W-1:0] rd_start;
    wire [WIDTH-1:0] ram_rd_data;

    assign skew_one = (skew == `CPO_SKEW_W'd1);

    // Place the read pointer skew - 1 entries behind the write pointer
    // Every skew from 2 up puts the start index below DEPTH, where arithmetic modulo the
    // pointer width is exact for any DEPTH.
    assign rd_start = skew_one ? {PTR_W{1'b0}} : START_BASE - skew[PTR_W-1:0];

    // Advance both pointers while recording
    always @* begin
        wr_ptr_next = {PTR_W{1'b0}};
        rd_ptr_next = rd_start;
        fill_next   = {FILL_W{1'b0}};
        if (record) begin
            wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
            rd_ptr_next = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
            fill_next   = (fill_reg == FULL_FILL) ? fill_reg : fill_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            fill_reg   <= {FILL_W{1'b0}};
        end else begin
            wr_ptr_reg <= wr_ptr_next;
            rd_ptr_reg <= rd_ptr_next;
            fill_reg   <= fill_next;
        end
    end

    // Bypass the RAM at skew 1
    // A RAM read issued in the write cycle returns the old entry.
    always @(posedge clk) begin
        if (record) begin
            bypass_reg <= in_data;
        end
    end

    cpo_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .wr_en(record),
        .wr_addr(wr_ptr_reg),
        .wr_data(in_data),
        .wr_mask({WIDTH{1'b1}}),
        .rd_en(record),
        .rd_addr(rd_ptr_reg),
        .rd_data(ram_rd_data)
    );

    // Show zeros until skew entries have been recorded
    assign filled   = ({{(`CPO_SKEW_W + 1) {1'b0}}, fill_reg} >= {{(FILL_W + 1) {1'b0}}, skew});
    assign out_data = {WIDTH{filled}} & (skew_one ? bypass_reg : ram_rd_data);

endmodule
