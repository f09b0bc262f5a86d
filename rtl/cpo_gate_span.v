// Gate line-crossing check

`include "cpo_defs.vh"

module cpo_gate_span (
    input wire [5:0] offset,
    input wire [`CPO_LEN_W-1:0] len,
    input wire [`CPO_SIZE_W-1:0] size,
    input wire [`CPO_BURST_W-1:0] burst,
    output wire crosses
);

    reg [15:0] burst_bytes;
    reg [15:0] burst_reach;
    reg [ 5:0] start;

    // Measure from the line base to the end of the burst
    always @(*) begin
        burst_bytes = ({8'd0, len} + 16'd1) << size;
        start = offset & ~((6'd1 << size) - 6'd1);
        if (burst == `CPO_BURST_FIXED) begin
            burst_reach = {10'd0, start} + (16'd1 << size);
        end else if (burst == `CPO_BURST_WRAP) begin
            burst_reach = burst_bytes;
        end else begin
            burst_reach = {10'd0, start} + burst_bytes;
        end
    end

    assign crosses = burst_reach > `CPO_LINE_BYTES;

endmodule
