// Delay line with its record request from a reset register

`include "cpo_defs.vh"

module eqy_delay_line_env (
    input wire clk,
    input wire rst_n,
    input wire record_next,
    input wire [`CPO_SKEW_W-1:0] skew,
    input wire in_data,
    output wire out_data
);

    reg record_reg;

    // Drive the record request as the sequencer does, from a register that resets low
    always @(posedge clk) begin
        if (!rst_n) begin
            record_reg <= 1'b0;
        end else begin
            record_reg <= record_next;
        end
    end

    cpo_delay_line #(
        .WIDTH(1)
    ) u_line (
        .clk(clk),
        .rst_n(rst_n),
        .record(record_reg),
        .skew(skew),
        .in_data(in_data),
        .out_data(out_data)
    );

endmodule
