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
    localparam integer START_INDEX = DEPTH + 2;
    localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
    localparam [PTR_W-1:0] START_BASE = START_INDEX[PTR_W-1:0];
    localparam [FILL_W-1:0] FULL_FILL = DEPTH;

    reg [PTR_W-1:0] wr_ptr_reg;
    reg [PTR_W-1:0] wr_ptr_next;
    reg [PTR_W-1:0] rd_ptr_reg;
    reg [PTR_W-1:0] rd_ptr_next;
    reg [FILL_W-1:0] fill_reg;
    reg [FILL_W-1:0] fill_next;
    reg [`CPO_SKEW_W-1:0] skew_reg;
    reg skew_one_reg;
    reg skew_two_reg;
    reg filled_next;
    reg [WIDTH-1:0] bypass_reg;
    reg [WIDTH-1:0] out_reg;
    reg [WIDTH-1:0] out_next;

    wire skew_one;
    wire skew_two;
    wire [PTR_W-1:0] rd_start;
    wire [WIDTH-1:0] ram_rd_data;

    assign skew_one = (skew == `CPO_SKEW_W'd1);
    assign skew_two = (skew == `CPO_SKEW_W'd2);

    // Place the read pointer skew - 2 entries behind the write pointer
    // The RAM is read a cycle ahead of the output register. Every skew from 3 up puts the
    // start index below DEPTH, where arithmetic modulo the pointer width is exact for any
    // DEPTH. Skews 1 and 2 take the input and the bypass register instead.
    assign rd_start = (skew_one || skew_two) ? {PTR_W{1'b0}} : START_BASE - skew[PTR_W-1:0];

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

    // Take the skew while idle
    // The skew only changes while the line is cleared, so the output selects can be
    // registers.
    always @(posedge clk) begin
        if (!rst_n) begin
            skew_reg <= `CPO_SKEW_W'd1;
            skew_one_reg <= 1'b1;
            skew_two_reg <= 1'b0;
        end else if (!record) begin
            skew_reg <= skew;
            skew_one_reg <= skew_one;
            skew_two_reg <= skew_two;
        end
    end

    // Keep the last input for skew 2
    // It is loaded in every cycle, because the output is zero until two inputs have been
    // recorded, and that keeps the record request off several hundred enables.
    always @(posedge clk) begin
        bypass_reg <= in_data;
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

    // Register the output, zero until skew entries have been recorded
    // The output comes straight from flops, because it reaches the comparator and the
    // checker responder through deep logic.
    always @* begin
        filled_next = ({{(`CPO_SKEW_W + 1) {1'b0}}, fill_next} >= {{(FILL_W + 1) {1'b0}}, skew_reg});
        if (skew_one_reg) begin
            out_next = in_data;
        end else if (skew_two_reg) begin
            out_next = bypass_reg;
        end else begin
            out_next = ram_rd_data;
        end
        out_next = {WIDTH{filled_next}} & out_next;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            out_reg <= {WIDTH{1'b0}};
        end else begin
            out_reg <= out_next;
        end
    end

    assign out_data = out_reg;

endmodule
