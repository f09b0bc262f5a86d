// AXI register slice

module cpo_axi_slice #(
    parameter WIDTH = 1
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data
);

    reg open_reg;
    reg m_valid_reg;
    reg [WIDTH-1:0] m_data_reg;
    reg skid_valid_reg;
    reg [WIDTH-1:0] skid_data_reg;

    wire s_ready_int;
    wire s_accept;
    wire out_free;
    reg m_valid_next;
    reg skid_valid_next;

    // Open the port one cycle after reset
    // The flag is a flop, so no ready depends on rst_n in the same cycle.
    assign s_ready_int = open_reg && !skid_valid_reg;
    assign s_accept = s_valid && s_ready_int;
    assign out_free = m_ready || !m_valid_reg;

    // Refill the output or park a stalled beat in the skid entry
    always @(*) begin
        m_valid_next = m_valid_reg;
        skid_valid_next = skid_valid_reg;
        if (out_free) begin
            m_valid_next = skid_valid_reg || s_accept;
            skid_valid_next = 1'b0;
        end else if (s_accept) begin
            skid_valid_next = 1'b1;
        end
    end

    // Update control
    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
            m_valid_reg <= 1'b0;
            skid_valid_reg <= 1'b0;
        end else begin
            open_reg <= 1'b1;
            m_valid_reg <= m_valid_next;
            skid_valid_reg <= skid_valid_next;
        end
    end

    // Move data
    always @(posedge clk) begin
        if (out_free) begin
            if (skid_valid_reg) begin
                m_data_reg <= skid_data_reg;
            end else if (s_accept) begin
                m_data_reg <= s_data;
            end
        end
    end

    // Copy every accepted beat into the skid entry
    // The copy only counts when the output stalls, so its enable leaves out m_ready, which is
    // often a late signal from the far side, and m_ready drives only the output register.
    always @(posedge clk) begin
        if (s_accept) begin
            skid_data_reg <= s_data;
        end
    end

    assign s_ready = s_ready_int;
    assign m_valid = m_valid_reg;
    assign m_data  = m_data_reg;

endmodule
