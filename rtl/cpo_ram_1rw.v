// Single-port RAM wrapper

module cpo_ram_1rw #(
    parameter DEPTH = 2,
    parameter WIDTH = 1
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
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
            localparam TILE_DEPTH = (DEPTH <= 128) ? 128 : 256;
            localparam TILE_WIDTH = 64;
            localparam TILE_AW = $clog2(TILE_DEPTH);
            localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
            localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
            localparam PAD_WIDTH = COLUMNS * TILE_WIDTH;
            localparam EXT_AW = ADDR_W + TILE_AW;

            wire [EXT_AW-1:0] addr_ext;
            wire [ADDR_W-1:0] bank_sel;
            wire [PAD_WIDTH-1:0] wdata_pad;
            // The pad bits of the last column are never read.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [BANKS*PAD_WIDTH-1:0] bank_data;
            /* verilator lint_on UNUSEDSIGNAL */

            // Split the address into bank and row
            assign addr_ext = {{TILE_AW{1'b0}}, addr};
            assign bank_sel = addr_ext[EXT_AW-1:TILE_AW];

            // Pad the last column
            if (PAD_WIDTH > WIDTH) begin : g_pad
                assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
            end else begin : g_no_pad
                assign wdata_pad = wdata;
            end

            genvar bank;
            genvar column;
            for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
                localparam [ADDR_W-1:0] BANK_INDEX = bank;
                wire bank_en = en && (bank_sel == BANK_INDEX);

                for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                    wire [TILE_WIDTH-1:0] tile_rdata;

                    assign bank_data[bank*PAD_WIDTH+column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

                    if (TILE_DEPTH == 128) begin : g_128x64
                        fakeram7_128x64 u_tile (
                            .clk(clk),
                            .ce_in(bank_en),
                            .we_in(we),
                            .addr_in(addr_ext[TILE_AW-1:0]),
                            .wd_in(wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out(tile_rdata)
                        );
                    end else begin : g_256x64
                        fakeram_256x64 u_tile (
                            .clk(clk),
                            .ce_in(bank_en),
                            .we_in(we),
                            .addr_in(addr_ext[TILE_AW-1:0]),
                            .wd_in(wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out(tile_rdata)
                        );
                    end
                end
            end

            // Select the answering bank
            // The bank is kept one-hot, so an address past the last bank reads zero instead of
            // indexing past the end of the bank outputs.
            if (BANKS == 1) begin : g_one_bank
                assign rdata = bank_data[WIDTH-1:0];
            end else begin : g_banks
                reg [BANKS-1:0] rd_hit_reg;
                reg [WIDTH-1:0] rdata_mux;
                wire [BANKS-1:0] rd_hit;
                integer index;

                for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hit
                    localparam [ADDR_W-1:0] BANK_INDEX = bank;
                    assign rd_hit[bank] = (bank_sel == BANK_INDEX);
                end

                always @(posedge clk) begin
                    if (en && !we) begin
                        rd_hit_reg <= rd_hit;
                    end
                end

                always @* begin
                    rdata_mux = {WIDTH{1'b0}};
                    for (index = 0; index < BANKS; index = index + 1) begin
                        rdata_mux = rdata_mux
                            | ({WIDTH{rd_hit_reg[index]}} & bank_data[index*PAD_WIDTH+:WIDTH]);
                    end
                end

                assign rdata = rdata_mux;
            end
`endif
        end else begin : g_flop
            reg [WIDTH-1:0] mem[0:DEPTH-1];
            reg [WIDTH-1:0] rdata_reg;

            // Write or read one word
            always @(posedge clk) begin
                if (en) begin
                    if (we) begin
                        mem[addr] <= wdata;
                    end else begin
                        rdata_reg <= mem[addr];
                    end
                end
            end

            assign rdata = rdata_reg;
        end
    endgenerate

endmodule
