// Flop FIFO

module cpo_fifo #(
    parameter WIDTH = 1,
    parameter DEPTH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

    localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam LEVEL_W = $clog2(DEPTH + 1);
    localparam [31:0] LAST_INDEX = DEPTH - 1;
    localparam [31:0] DEPTH_COUNT = DEPTH;
    localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
    localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH_COUNT[LEVEL_W-1:0];

    reg [WIDTH-1:0] slot_reg[0:DEPTH-1];
    reg [PTR_W-1:0] wr_ptr_reg;
    reg [PTR_W-1:0] rd_ptr_reg;
    reg [LEVEL_W-1:0] level_reg;
    reg open_reg;

    wire push;
    wire pop;
    wire in_ready_int;
    wire out_valid_int;

    // Open the input one cycle after reset
    assign in_ready_int = open_reg && (level_reg != FULL_LEVEL);
    assign out_valid_int = (level_reg != {LEVEL_W{1'b0}});
    assign push = in_valid && in_ready_int;
    assign pop = out_valid_int && out_ready;

    // Advance pointers and level
    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            level_reg  <= {LEVEL_W{1'b0}};
            open_reg   <= 1'b0;
        end else begin
            open_reg <= 1'b1;
            if (push) begin
                wr_ptr_reg <= (wr_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= (rd_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
            end
            if (push && !pop) begin
                level_reg <= level_reg + 1'b1;
            end else if (pop && !push) begin
                level_reg <= level_reg - 1'b1;
            end
        end
    end

    // Store entry
    always @(posedge clk) begin
        if (push) begin
            slot_reg[wr_ptr_reg] <= in_data;
        end
    end

    assign in_ready = in_ready_int;
    assign out_valid = out_valid_int;
    assign out_data = slot_reg[rd_ptr_reg];
    assign level = level_reg;

endmodule
