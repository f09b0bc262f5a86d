// Single-port RAM macro model

module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output reg [63:0] rd_out
);

    localparam WORD_W = 64;

    reg [63:0] mem[0:127];

    // The read port is unknown during a write, so the model drives X to
    // expose any reader that expects the last word to be held.
    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in) begin
                mem[addr_in] <= wd_in;
                rd_out <= {WORD_W{1'bx}};
            end else begin
                rd_out <= mem[addr_in];
            end
        end
    end

endmodule
