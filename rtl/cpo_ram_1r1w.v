// Two-port RAM wrapper

module cpo_ram_1r1w #(
    parameter DEPTH = 2,
    parameter WIDTH = 1
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire [WIDTH-1:0] wr_mask,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

`ifdef CPO_ASAP7
    localparam ADDR_W = $clog2(DEPTH);
    localparam FLOP_MAX_BITS = 4096;
    localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
    localparam USE_MACRO = 0;
`endif

    generate
        if (USE_MACRO) begin : g_macro
`ifdef CPO_ASAP7
            // Choose the tile by depth
            localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
            localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
            localparam TILE_AW = $clog2(TILE_DEPTH);
            localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
            localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
            localparam PAD_WIDTH = COLUMNS * TILE_WIDTH;
            localparam EXT_AW = ADDR_W + TILE_AW;

            wire [EXT_AW-1:0] wr_addr_ext;
            wire [EXT_AW-1:0] rd_addr_ext;
            wire [ADDR_W-1:0] wr_bank;
            wire [ADDR_W-1:0] rd_bank;
            wire [PAD_WIDTH-1:0] wr_data_pad;
            wire [PAD_WIDTH-1:0] wr_mask_pad;
            // The pad bits of the last column are never read.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [BANKS*PAD_WIDTH-1:0] bank_data;
            /* verilator lint_on UNUSEDSIGNAL */

            // Split addresses into bank and row
            assign wr_addr_ext = {{TILE_AW{1'b0}}, wr_addr};
            assign rd_addr_ext = {{TILE_AW{1'b0}}, rd_addr};
            assign wr_bank = wr_addr_ext[EXT_AW-1:TILE_AW];
            assign rd_bank = rd_addr_ext[EXT_AW-1:TILE_AW];

            // Pad the last column with masked bits
            if (PAD_WIDTH > WIDTH) begin : g_pad
                assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
                assign wr_mask_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_mask};
            end else begin : g_no_pad
                assign wr_data_pad = wr_data;
                assign wr_mask_pad = wr_mask;
            end

            genvar bank;
            genvar column;
            for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
                localparam [ADDR_W-1:0] BANK_INDEX = bank;
                wire bank_wr_en = wr_en && (wr_bank == BANK_INDEX);
                wire bank_rd_en = rd_en && (rd_bank == BANK_INDEX);

                for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                    wire [TILE_WIDTH-1:0] tile_rdata;

                    assign bank_data[bank*PAD_WIDTH+column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

                    if (TILE_DEPTH == 32) begin : g_32x46
                        fakeregfile_32x46 u_tile (
                            .rclk(clk),
                            .wclk(clk),
                            .ren_in(bank_rd_en),
                            .raddr_in(rd_addr_ext[TILE_AW-1:0]),
                            .rdata_out(tile_rdata),
                            .wen_in(bank_wr_en),
                            .waddr_in(wr_addr_ext[TILE_AW-1:0]),
                            .wdata_in(wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
                            .wmask_in(wr_mask_pad[column*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else if (TILE_DEPTH == 64) begin : g_64x64
                        fakeregfile_64x64 u_tile (
                            .rclk(clk),
                            .wclk(clk),
                            .ren_in(bank_rd_en),
                            .raddr_in(rd_addr_ext[TILE_AW-1:0]),
                            .rdata_out(tile_rdata),
                            .wen_in(bank_wr_en),
                            .waddr_in(wr_addr_ext[TILE_AW-1:0]),
                            .wdata_in(wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
                            .wmask_in(wr_mask_pad[column*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else begin : g_128x64
                        fakeregfile_128x64 u_tile (
                            .rclk(clk),
                            .wclk(clk),
                            .ren_in(bank_rd_en),
                            .raddr_in(rd_addr_ext[TILE_AW-1:0]),
                            .rdata_out(tile_rdata),
                            .wen_in(bank_wr_en),
                            .waddr_in(wr_addr_ext[TILE_AW-1:0]),
                            .wdata_in(wr_data_pad[column*TILE_WIDTH+:TILE_WIDTH]),
                            .wmask_in(wr_mask_pad[column*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end
                end
            end

            // Select the answering bank
            // The bank is kept one-hot, so an address past the last bank reads zero instead of
            // indexing past the end of the bank outputs.
            if (BANKS == 1) begin : g_one_bank
                assign rd_data = bank_data[WIDTH-1:0];
            end else begin : g_banks
                reg [BANKS-1:0] rd_hit_reg;
                reg [WIDTH-1:0] rd_data_mux;
                wire [BANKS-1:0] rd_hit;
                integer index;

                for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hit
                    localparam [ADDR_W-1:0] BANK_INDEX = bank;
                    assign rd_hit[bank] = (rd_bank == BANK_INDEX);
                end

                always @(posedge clk) begin
                    if (rd_en) begin
                        rd_hit_reg <= rd_hit;
                    end
                end

                always @* begin
                    rd_data_mux = {WIDTH{1'b0}};
                    for (index = 0; index < BANKS; index = index + 1) begin
                        rd_data_mux = rd_data_mux
                            | ({WIDTH{rd_hit_reg[index]}} & bank_data[index*PAD_WIDTH+:WIDTH]);
                    end
                end

                assign rd_data = rd_data_mux;
            end
`endif
        end else begin : g_flop
            reg [WIDTH-1:0] mem[0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            // Write under mask
            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
                end
            end

            // Read the old contents
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_data_reg <= mem[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;
        end
    endgenerate

endmodule
