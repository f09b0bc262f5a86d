// Gated write buffer testbench

`include "cpo_defs.vh"

module tb_gate;

    // Sizes and address map
    localparam int BIG_LINES = 256;
    localparam int SMALL_LINES = 8;
    localparam int MEM_BYTES = 262144;
    localparam logic [39:0] MEM_BASE = 40'h00_8000_0000;
    localparam logic [39:0] DEV_BASE = 40'h00_1000_0000;
    localparam int WR_N = 1024;
    localparam int RD_N = 1024;
    localparam int BEATS_MAX = 16;
    localparam int ML_N = 1024;
    localparam int FW_N = 1024;
    localparam int FR_N = 1024;
    localparam int WAIT_LIMIT = 60000;
    localparam longint NO_SERIAL = 64'h7fff_ffff_ffff_ffff;

    // Write, read and source kinds
    localparam int K_GATED = 0;
    localparam int K_PASS = 1;
    localparam int K_REFUSED = 2;
    localparam int K_DROPPED = 3;
    localparam int R_NORMAL = 0;
    localparam int R_DEVICE = 1;
    localparam int R_REFUSED = 2;
    localparam int SRC_PASS = 0;
    localparam int SRC_LINE = 1;

    // Attributes the core models use
    localparam logic [3:0] CACHE_NORMAL = 4'b0011;
    localparam logic [3:0] CACHE_DEVICE = 4'b0000;

    // Clock, reset and size selection
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    bit use_small = 1'b0;
    int lines_cfg = BIG_LINES;
    longint now = 0;

    always #5 clk = ~clk;

    // Core-side channel drivers
    logic [`CPO_FID_W-1:0] s_axi_awid = '0;
    logic [`CPO_ADDR_W-1:0] s_axi_awaddr = '0;
    logic [`CPO_LEN_W-1:0] s_axi_awlen = '0;
    logic [`CPO_SIZE_W-1:0] s_axi_awsize = '0;
    logic [`CPO_BURST_W-1:0] s_axi_awburst = '0;
    logic s_axi_awlock = 1'b0;
    logic [`CPO_CACHE_W-1:0] s_axi_awcache = '0;
    logic [`CPO_PROT_W-1:0] s_axi_awprot = '0;
    logic s_axi_awvalid = 1'b0;
    logic [`CPO_DATA_W-1:0] s_axi_wdata = '0;
    logic [`CPO_STRB_W-1:0] s_axi_wstrb = '0;
    logic s_axi_wlast = 1'b0;
    logic s_axi_wvalid = 1'b0;
    logic s_axi_bready = 1'b0;
    logic [`CPO_FID_W-1:0] s_axi_arid = '0;
    logic [`CPO_ADDR_W-1:0] s_axi_araddr = '0;
    logic [`CPO_LEN_W-1:0] s_axi_arlen = '0;
    logic [`CPO_SIZE_W-1:0] s_axi_arsize = '0;
    logic [`CPO_BURST_W-1:0] s_axi_arburst = '0;
    logic s_axi_arlock = 1'b0;
    logic [`CPO_CACHE_W-1:0] s_axi_arcache = '0;
    logic [`CPO_PROT_W-1:0] s_axi_arprot = '0;
    logic s_axi_arvalid = 1'b0;
    logic s_axi_rready = 1'b0;

    // Fabric-side channel drivers
    logic m_axi_awready = 1'b0;
    logic m_axi_wready = 1'b0;
    logic [`CPO_FID_W-1:0] m_axi_bid = '0;
    logic [`CPO_RESP_W-1:0] m_axi_bresp = '0;
    logic m_axi_bvalid = 1'b0;
    logic m_axi_arready = 1'b0;
    logic [`CPO_FID_W-1:0] m_axi_rid = '0;
    logic [`CPO_DATA_W-1:0] m_axi_rdata = '0;
    logic [`CPO_RESP_W-1:0] m_axi_rresp = '0;
    logic m_axi_rlast = 1'b0;
    logic m_axi_rvalid = 1'b0;

    // Pair control inputs
    logic lock_active = 1'b0;
    logic gate_discard = 1'b0;
    logic epoch_commit = 1'b0;
    logic cfg_load = 1'b0;
    logic [`CPO_WMARK_W-1:0] cfg_wmark = 7'd75;
    logic [`CPO_SKEW_W-1:0] cfg_skew = 5'd2;
    logic log_room = 1'b1;

    // Outputs of the selected gate
    wire s_axi_awready;
    wire s_axi_wready;
    wire [`CPO_FID_W-1:0] s_axi_bid;
    wire [`CPO_RESP_W-1:0] s_axi_bresp;
    wire s_axi_bvalid;
    wire s_axi_arready;
    wire [`CPO_FID_W-1:0] s_axi_rid;
    wire [`CPO_DATA_W-1:0] s_axi_rdata;
    wire [`CPO_RESP_W-1:0] s_axi_rresp;
    wire s_axi_rlast;
    wire s_axi_rvalid;
    wire [`CPO_FID_W-1:0] m_axi_awid;
    wire [`CPO_ADDR_W-1:0] m_axi_awaddr;
    wire [`CPO_LEN_W-1:0] m_axi_awlen;
    wire [`CPO_SIZE_W-1:0] m_axi_awsize;
    wire [`CPO_BURST_W-1:0] m_axi_awburst;
    wire m_axi_awlock;
    wire [`CPO_CACHE_W-1:0] m_axi_awcache;
    wire [`CPO_PROT_W-1:0] m_axi_awprot;
    wire m_axi_awvalid;
    wire [`CPO_DATA_W-1:0] m_axi_wdata;
    wire [`CPO_STRB_W-1:0] m_axi_wstrb;
    wire m_axi_wlast;
    wire m_axi_wvalid;
    wire m_axi_bready;
    wire [`CPO_FID_W-1:0] m_axi_arid;
    wire [`CPO_ADDR_W-1:0] m_axi_araddr;
    wire [`CPO_LEN_W-1:0] m_axi_arlen;
    wire [`CPO_SIZE_W-1:0] m_axi_arsize;
    wire [`CPO_BURST_W-1:0] m_axi_arburst;
    wire m_axi_arlock;
    wire [`CPO_CACHE_W-1:0] m_axi_arcache;
    wire [`CPO_PROT_W-1:0] m_axi_arprot;
    wire m_axi_arvalid;
    wire m_axi_rready;
    wire gate_ckpt_req;
    wire gate_open_busy;
    wire gate_empty;
    wire gate_write_error;
    wire gate_prot_error;

    // Per-instance outputs, index 0 is the full size
    wire [1:0] x_s_axi_awready;
    wire [1:0] x_s_axi_wready;
    wire [1:0][`CPO_FID_W-1:0] x_s_axi_bid;
    wire [1:0][`CPO_RESP_W-1:0] x_s_axi_bresp;
    wire [1:0] x_s_axi_bvalid;
    wire [1:0] x_s_axi_arready;
    wire [1:0][`CPO_FID_W-1:0] x_s_axi_rid;
    wire [1:0][`CPO_DATA_W-1:0] x_s_axi_rdata;
    wire [1:0][`CPO_RESP_W-1:0] x_s_axi_rresp;
    wire [1:0] x_s_axi_rlast;
    wire [1:0] x_s_axi_rvalid;
    wire [1:0][`CPO_FID_W-1:0] x_m_axi_awid;
    wire [1:0][`CPO_ADDR_W-1:0] x_m_axi_awaddr;
    wire [1:0][`CPO_LEN_W-1:0] x_m_axi_awlen;
    wire [1:0][`CPO_SIZE_W-1:0] x_m_axi_awsize;
    wire [1:0][`CPO_BURST_W-1:0] x_m_axi_awburst;
    wire [1:0] x_m_axi_awlock;
    wire [1:0][`CPO_CACHE_W-1:0] x_m_axi_awcache;
    wire [1:0][`CPO_PROT_W-1:0] x_m_axi_awprot;
    wire [1:0] x_m_axi_awvalid;
    wire [1:0][`CPO_DATA_W-1:0] x_m_axi_wdata;
    wire [1:0][`CPO_STRB_W-1:0] x_m_axi_wstrb;
    wire [1:0] x_m_axi_wlast;
    wire [1:0] x_m_axi_wvalid;
    wire [1:0] x_m_axi_bready;
    wire [1:0][`CPO_FID_W-1:0] x_m_axi_arid;
    wire [1:0][`CPO_ADDR_W-1:0] x_m_axi_araddr;
    wire [1:0][`CPO_LEN_W-1:0] x_m_axi_arlen;
    wire [1:0][`CPO_SIZE_W-1:0] x_m_axi_arsize;
    wire [1:0][`CPO_BURST_W-1:0] x_m_axi_arburst;
    wire [1:0] x_m_axi_arlock;
    wire [1:0][`CPO_CACHE_W-1:0] x_m_axi_arcache;
    wire [1:0][`CPO_PROT_W-1:0] x_m_axi_arprot;
    wire [1:0] x_m_axi_arvalid;
    wire [1:0] x_m_axi_rready;
    wire [1:0] x_gate_ckpt_req;
    wire [1:0] x_gate_open_busy;
    wire [1:0] x_gate_empty;
    wire [1:0] x_gate_write_error;
    wire [1:0] x_gate_prot_error;

    // Gates under test; the one not selected is held in reset
    genvar gi;
    generate
        for (gi = 0; gi < 2; gi = gi + 1) begin : g_dut
            wire dut_rst_n = rst_n & (use_small == (gi == 1));

            cpo_gate #(
                .LINES(gi == 0 ? BIG_LINES : SMALL_LINES)
            ) u_gate (
                .clk(clk),
                .rst_n(dut_rst_n),
                .s_axi_awid(s_axi_awid),
                .s_axi_awaddr(s_axi_awaddr),
                .s_axi_awlen(s_axi_awlen),
                .s_axi_awsize(s_axi_awsize),
                .s_axi_awburst(s_axi_awburst),
                .s_axi_awlock(s_axi_awlock),
                .s_axi_awcache(s_axi_awcache),
                .s_axi_awprot(s_axi_awprot),
                .s_axi_awvalid(s_axi_awvalid),
                .s_axi_awready(x_s_axi_awready[gi]),
                .s_axi_wdata(s_axi_wdata),
                .s_axi_wstrb(s_axi_wstrb),
                .s_axi_wlast(s_axi_wlast),
                .s_axi_wvalid(s_axi_wvalid),
                .s_axi_wready(x_s_axi_wready[gi]),
                .s_axi_bid(x_s_axi_bid[gi]),
                .s_axi_bresp(x_s_axi_bresp[gi]),
                .s_axi_bvalid(x_s_axi_bvalid[gi]),
                .s_axi_bready(s_axi_bready),
                .s_axi_arid(s_axi_arid),
                .s_axi_araddr(s_axi_araddr),
                .s_axi_arlen(s_axi_arlen),
                .s_axi_arsize(s_axi_arsize),
                .s_axi_arburst(s_axi_arburst),
                .s_axi_arlock(s_axi_arlock),
                .s_axi_arcache(s_axi_arcache),
                .s_axi_arprot(s_axi_arprot),
                .s_axi_arvalid(s_axi_arvalid),
                .s_axi_arready(x_s_axi_arready[gi]),
                .s_axi_rid(x_s_axi_rid[gi]),
                .s_axi_rdata(x_s_axi_rdata[gi]),
                .s_axi_rresp(x_s_axi_rresp[gi]),
                .s_axi_rlast(x_s_axi_rlast[gi]),
                .s_axi_rvalid(x_s_axi_rvalid[gi]),
                .s_axi_rready(s_axi_rready),
                .m_axi_awid(x_m_axi_awid[gi]),
                .m_axi_awaddr(x_m_axi_awaddr[gi]),
                .m_axi_awlen(x_m_axi_awlen[gi]),
                .m_axi_awsize(x_m_axi_awsize[gi]),
                .m_axi_awburst(x_m_axi_awburst[gi]),
                .m_axi_awlock(x_m_axi_awlock[gi]),
                .m_axi_awcache(x_m_axi_awcache[gi]),
                .m_axi_awprot(x_m_axi_awprot[gi]),
                .m_axi_awvalid(x_m_axi_awvalid[gi]),
                .m_axi_awready(m_axi_awready),
                .m_axi_wdata(x_m_axi_wdata[gi]),
                .m_axi_wstrb(x_m_axi_wstrb[gi]),
                .m_axi_wlast(x_m_axi_wlast[gi]),
                .m_axi_wvalid(x_m_axi_wvalid[gi]),
                .m_axi_wready(m_axi_wready),
                .m_axi_bid(m_axi_bid),
                .m_axi_bresp(m_axi_bresp),
                .m_axi_bvalid(m_axi_bvalid),
                .m_axi_bready(x_m_axi_bready[gi]),
                .m_axi_arid(x_m_axi_arid[gi]),
                .m_axi_araddr(x_m_axi_araddr[gi]),
                .m_axi_arlen(x_m_axi_arlen[gi]),
                .m_axi_arsize(x_m_axi_arsize[gi]),
                .m_axi_arburst(x_m_axi_arburst[gi]),
                .m_axi_arlock(x_m_axi_arlock[gi]),
                .m_axi_arcache(x_m_axi_arcache[gi]),
                .m_axi_arprot(x_m_axi_arprot[gi]),
                .m_axi_arvalid(x_m_axi_arvalid[gi]),
                .m_axi_arready(m_axi_arready),
                .m_axi_rid(m_axi_rid),
                .m_axi_rdata(m_axi_rdata),
                .m_axi_rresp(m_axi_rresp),
                .m_axi_rlast(m_axi_rlast),
                .m_axi_rvalid(m_axi_rvalid),
                .m_axi_rready(x_m_axi_rready[gi]),
                .lock_active(lock_active),
                .gate_discard(gate_discard),
                .epoch_commit(epoch_commit),
                .cfg_load(cfg_load),
                .cfg_wmark(cfg_wmark),
                .cfg_skew(cfg_skew),
                .log_room(log_room),
                .gate_ckpt_req(x_gate_ckpt_req[gi]),
                .gate_open_busy(x_gate_open_busy[gi]),
                .gate_empty(x_gate_empty[gi]),
                .gate_write_error(x_gate_write_error[gi]),
                .gate_prot_error(x_gate_prot_error[gi])
            );
        end
    endgenerate

    // Select the outputs of the gate under test
    assign s_axi_awready = x_s_axi_awready[use_small];
    assign s_axi_wready = x_s_axi_wready[use_small];
    assign s_axi_bid = x_s_axi_bid[use_small];
    assign s_axi_bresp = x_s_axi_bresp[use_small];
    assign s_axi_bvalid = x_s_axi_bvalid[use_small];
    assign s_axi_arready = x_s_axi_arready[use_small];
    assign s_axi_rid = x_s_axi_rid[use_small];
    assign s_axi_rdata = x_s_axi_rdata[use_small];
    assign s_axi_rresp = x_s_axi_rresp[use_small];
    assign s_axi_rlast = x_s_axi_rlast[use_small];
    assign s_axi_rvalid = x_s_axi_rvalid[use_small];
    assign m_axi_awid = x_m_axi_awid[use_small];
    assign m_axi_awaddr = x_m_axi_awaddr[use_small];
    assign m_axi_awlen = x_m_axi_awlen[use_small];
    assign m_axi_awsize = x_m_axi_awsize[use_small];
    assign m_axi_awburst = x_m_axi_awburst[use_small];
    assign m_axi_awlock = x_m_axi_awlock[use_small];
    assign m_axi_awcache = x_m_axi_awcache[use_small];
    assign m_axi_awprot = x_m_axi_awprot[use_small];
    assign m_axi_awvalid = x_m_axi_awvalid[use_small];
    assign m_axi_wdata = x_m_axi_wdata[use_small];
    assign m_axi_wstrb = x_m_axi_wstrb[use_small];
    assign m_axi_wlast = x_m_axi_wlast[use_small];
    assign m_axi_wvalid = x_m_axi_wvalid[use_small];
    assign m_axi_bready = x_m_axi_bready[use_small];
    assign m_axi_arid = x_m_axi_arid[use_small];
    assign m_axi_araddr = x_m_axi_araddr[use_small];
    assign m_axi_arlen = x_m_axi_arlen[use_small];
    assign m_axi_arsize = x_m_axi_arsize[use_small];
    assign m_axi_arburst = x_m_axi_arburst[use_small];
    assign m_axi_arlock = x_m_axi_arlock[use_small];
    assign m_axi_arcache = x_m_axi_arcache[use_small];
    assign m_axi_arprot = x_m_axi_arprot[use_small];
    assign m_axi_arvalid = x_m_axi_arvalid[use_small];
    assign m_axi_rready = x_m_axi_rready[use_small];
    assign gate_ckpt_req = x_gate_ckpt_req[use_small];
    assign gate_open_busy = x_gate_open_busy[use_small];
    assign gate_empty = x_gate_empty[use_small];
    assign gate_write_error = x_gate_write_error[use_small];
    assign gate_prot_error = x_gate_prot_error[use_small];

    `include "gate_env.svh"
    `include "gate_tests.svh"

endmodule
