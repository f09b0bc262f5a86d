// Core test port registers

`include "cpo_bist_defs.vh"

module cpo_bist_port (
    input wire clk,
    input wire rst_n,

    // Core under test
    input wire [`CPO_BIST_CORE_W-1:0] act_core,

    // Test port values for the next cycle
    input wire test_mode_next,
    input wire scan_en_next,
    input wire clk_en_next,
    input wire core_reset_next,

    // Scan path
    input wire strobe,
    input wire test_start,
    input wire [`CPO_BIST_CHAINS-1:0] stim,
    output wire [`CPO_BIST_CHAINS-1:0] scan_out,

    // Core test ports
    output wire [`CPO_BIST_CORES-1:0] core_test_mode,
    output wire [`CPO_BIST_CORES-1:0] core_scan_en,
    output wire [`CPO_BIST_CORES-1:0] core_clk_en,
    output wire [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_in,
    input wire [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_out,
    output wire [`CPO_BIST_CORES-1:0] core_reset
);

    localparam CORES = `CPO_BIST_CORES;
    localparam CHAINS = `CPO_BIST_CHAINS;

    reg [CORES-1:0] test_mode_reg;
    reg [CORES-1:0] scan_en_reg;
    reg [CORES-1:0] clk_en_reg;
    reg [CORES-1:0] core_reset_reg;
    reg [CORES*CHAINS-1:0] scan_in_reg;
    reg [CHAINS-1:0] scan_out_reg;
    reg [CHAINS-1:0] scan_out_next;

    // Select the scan-out of the core under test
    always @* begin
        case (act_core)
            2'd0: scan_out_next = core_scan_out[0*CHAINS+:CHAINS];
            2'd1: scan_out_next = core_scan_out[1*CHAINS+:CHAINS];
            2'd2: scan_out_next = core_scan_out[2*CHAINS+:CHAINS];
            default: scan_out_next = core_scan_out[3*CHAINS+:CHAINS];
        endcase
    end

    // Drive every core, clamping the others to functional values
    genvar core;
    generate
        for (core = 0; core < CORES; core = core + 1) begin : g_core
            wire selected;
            wire testing;

            assign selected = (act_core == core);
            assign testing  = selected && test_mode_next;

            always @(posedge clk) begin
                if (!rst_n) begin
                    test_mode_reg[core] <= 1'b0;
                    scan_en_reg[core] <= 1'b0;
                    clk_en_reg[core] <= 1'b1;
                    core_reset_reg[core] <= 1'b0;
                    scan_in_reg[core*CHAINS+:CHAINS] <= {CHAINS{1'b0}};
                end else begin
                    test_mode_reg[core] <= testing;
                    scan_en_reg[core] <= testing && scan_en_next;
                    clk_en_reg[core] <= !testing || clk_en_next;
                    core_reset_reg[core] <= selected && core_reset_next;

                    // Hold scan-in at zero outside test mode
                    if (!testing || test_start) begin
                        scan_in_reg[core*CHAINS+:CHAINS] <= {CHAINS{1'b0}};
                    end else if (strobe) begin
                        scan_in_reg[core*CHAINS+:CHAINS] <= stim;
                    end
                end
            end
        end
    endgenerate

    // Capture the scan-out entry register at each strobe
    always @(posedge clk) begin
        if (!rst_n) begin
            scan_out_reg <= {CHAINS{1'b0}};
        end else if (test_start) begin
            scan_out_reg <= {CHAINS{1'b0}};
        end else if (strobe) begin
            scan_out_reg <= scan_out_next;
        end
    end

    assign core_test_mode = test_mode_reg;
    assign core_scan_en = scan_en_reg;
    assign core_clk_en = clk_en_reg;
    assign core_reset = core_reset_reg;
    assign core_scan_in = scan_in_reg;
    assign scan_out = scan_out_reg;

endmodule
