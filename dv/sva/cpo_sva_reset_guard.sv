// Reset guard of the bound checkers

// The cluster testbench reads the checker lists of both blocks, so the module is guarded
`ifndef CPO_SVA_RESET_GUARD_SV
`define CPO_SVA_RESET_GUARD_SV

// A synchronous reset leaves $past, $rose, $fell and $stable comparing reset values with the
// values from before it, so a checker holds such checks off for LOOK_BACK edges after the reset.
module cpo_sva_reset_guard #(
    parameter int LOOK_BACK = 1
) (
    input logic clk,
    input logic rst_n,
    output logic reset_recent
);

    logic [1:0] since_reset;

    // Count the edges since reset
    always @(posedge clk) begin
        if (!rst_n) begin
            since_reset <= '0;
        end else if (since_reset < LOOK_BACK) begin
            since_reset <= since_reset + 1'b1;
        end
    end

    assign reset_recent = !rst_n || (since_reset < LOOK_BACK);

endmodule

`endif
