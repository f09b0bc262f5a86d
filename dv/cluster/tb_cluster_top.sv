// Cluster testbench: Chirripo-DCLS and the logic BIST controller

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"
`include "tb_bist_defs.svh"

module tb_cluster;

  `include "tb_func.svh"

  localparam WATCHDOG_IDLE = 100000;
  localparam WATCHDOG_TOTAL = 2000000;

  // Clock, reset and cycle count
  reg clk;
  reg rst_n;
  reg [63:0] cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= !rst_n ? 64'd0 : cycle + 64'd1;

  // Core ports of Chirripo-DCLS
  wire [4*`CPO_ID_W-1:0] s_axi_awid;
  wire [4*`CPO_ADDR_W-1:0] s_axi_awaddr;
  wire [4*`CPO_LEN_W-1:0] s_axi_awlen;
  wire [4*`CPO_SIZE_W-1:0] s_axi_awsize;
  wire [4*`CPO_BURST_W-1:0] s_axi_awburst;
  wire [3:0] s_axi_awlock;
  wire [4*`CPO_CACHE_W-1:0] s_axi_awcache;
  wire [4*`CPO_PROT_W-1:0] s_axi_awprot;
  wire [3:0] s_axi_awvalid;
  wire [3:0] s_axi_awready;
  wire [4*`CPO_DATA_W-1:0] s_axi_wdata;
  wire [4*`CPO_STRB_W-1:0] s_axi_wstrb;
  wire [3:0] s_axi_wlast;
  wire [3:0] s_axi_wvalid;
  wire [3:0] s_axi_wready;
  wire [4*`CPO_ID_W-1:0] s_axi_bid;
  wire [4*`CPO_RESP_W-1:0] s_axi_bresp;
  wire [3:0] s_axi_bvalid;
  wire [3:0] s_axi_bready;
  wire [4*`CPO_ID_W-1:0] s_axi_arid;
  wire [4*`CPO_ADDR_W-1:0] s_axi_araddr;
  wire [4*`CPO_LEN_W-1:0] s_axi_arlen;
  wire [4*`CPO_SIZE_W-1:0] s_axi_arsize;
  wire [4*`CPO_BURST_W-1:0] s_axi_arburst;
  wire [3:0] s_axi_arlock;
  wire [4*`CPO_CACHE_W-1:0] s_axi_arcache;
  wire [4*`CPO_PROT_W-1:0] s_axi_arprot;
  wire [3:0] s_axi_arvalid;
  wire [3:0] s_axi_arready;
  wire [4*`CPO_ID_W-1:0] s_axi_rid;
  wire [4*`CPO_DATA_W-1:0] s_axi_rdata;
  wire [4*`CPO_RESP_W-1:0] s_axi_rresp;
  wire [3:0] s_axi_rlast;
  wire [3:0] s_axi_rvalid;
  wire [3:0] s_axi_rready;
  wire [4*`CPO_RET_SLOTS-1:0] core_ret_valid;
  wire [4*`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] core_ret_pc;
  wire [4*`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] core_ret_insn;
  wire [4*`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] core_ret_rd;
  wire [4*`CPO_RET_SLOTS-1:0] core_ret_wen;
  wire [4*`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] core_ret_wdata;
  wire [3:0] core_drain_req;
  wire [3:0] core_drain_ack;
  wire [3:0] core_flush_req;
  wire [3:0] core_flush_ack;
  wire [3:0] core_st_valid;
  wire [3:0] core_st_ready;
  wire [3:0] core_st_write;
  wire [4*`CPO_ST_ADDR_W-1:0] core_st_addr;
  wire [4*`CPO_ST_DATA_W-1:0] core_st_wdata;
  wire [3:0] core_st_rvalid;
  wire [4*`CPO_ST_DATA_W-1:0] core_st_rdata;
  reg [4*`CPO_IRQ_W-1:0] irq_i;
  wire [4*`CPO_IRQ_W-1:0] core_irq_o;

  // Offline handshake, joined directly between the two blocks
  wire [3:0] offline_req;
  wire [3:0] offline_ack;
  wire [3:0] offline_deny;

  // Requester settings of the shared helpers. The BIST controller is the only requester here,
  // so these stay at their idle values.
  reg [3:0] offline_want;
  reg [2*4-1:0] offline_expect;
  reg [5*4-1:0] offline_drain_log;
  reg [5*4-1:0] offline_flush_log;

  // Fabric ports
  wire [2*`CPO_FID_W-1:0] m_axi_awid;
  wire [2*`CPO_ADDR_W-1:0] m_axi_awaddr;
  wire [2*`CPO_LEN_W-1:0] m_axi_awlen;
  wire [2*`CPO_SIZE_W-1:0] m_axi_awsize;
  wire [2*`CPO_BURST_W-1:0] m_axi_awburst;
  wire [1:0] m_axi_awlock;
  wire [2*`CPO_CACHE_W-1:0] m_axi_awcache;
  wire [2*`CPO_PROT_W-1:0] m_axi_awprot;
  wire [1:0] m_axi_awvalid;
  wire [1:0] m_axi_awready;
  wire [2*`CPO_DATA_W-1:0] m_axi_wdata;
  wire [2*`CPO_STRB_W-1:0] m_axi_wstrb;
  wire [1:0] m_axi_wlast;
  wire [1:0] m_axi_wvalid;
  wire [1:0] m_axi_wready;
  wire [2*`CPO_FID_W-1:0] m_axi_bid;
  wire [2*`CPO_RESP_W-1:0] m_axi_bresp;
  wire [1:0] m_axi_bvalid;
  wire [1:0] m_axi_bready;
  wire [2*`CPO_FID_W-1:0] m_axi_arid;
  wire [2*`CPO_ADDR_W-1:0] m_axi_araddr;
  wire [2*`CPO_LEN_W-1:0] m_axi_arlen;
  wire [2*`CPO_SIZE_W-1:0] m_axi_arsize;
  wire [2*`CPO_BURST_W-1:0] m_axi_arburst;
  wire [1:0] m_axi_arlock;
  wire [2*`CPO_CACHE_W-1:0] m_axi_arcache;
  wire [2*`CPO_PROT_W-1:0] m_axi_arprot;
  wire [1:0] m_axi_arvalid;
  wire [1:0] m_axi_arready;
  wire [2*`CPO_FID_W-1:0] m_axi_rid;
  wire [2*`CPO_DATA_W-1:0] m_axi_rdata;
  wire [2*`CPO_RESP_W-1:0] m_axi_rresp;
  wire [1:0] m_axi_rlast;
  wire [1:0] m_axi_rvalid;
  wire [1:0] m_axi_rready;

  // APB and fault of Chirripo-DCLS
  wire s_apb_psel;
  wire s_apb_penable;
  wire s_apb_pwrite;
  wire [`CPO_APB_ADDR_W-1:0] s_apb_paddr;
  wire [`CPO_APB_DATA_W-1:0] s_apb_pwdata;
  wire [3:0] s_apb_pstrb;
  wire [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [`CPO_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire [1:0] fault_o;

  `include "tb_dut.svh"

  // Core test ports
  wire [3:0] core_test_mode;
  wire [3:0] core_scan_en;
  wire [3:0] core_clk_en;
  wire [4*64-1:0] core_scan_in;
  wire [4*64-1:0] core_scan_out;
  wire [3:0] core_reset;

  // Pattern read port
  wire [5:0] bist_axi_arid;
  wire [39:0] bist_axi_araddr;
  wire [7:0] bist_axi_arlen;
  wire [2:0] bist_axi_arsize;
  wire [1:0] bist_axi_arburst;
  wire bist_axi_arlock;
  wire [3:0] bist_axi_arcache;
  wire [2:0] bist_axi_arprot;
  wire bist_axi_arvalid;
  wire bist_axi_arready;
  wire [5:0] bist_axi_rid;
  wire [127:0] bist_axi_rdata;
  wire [1:0] bist_axi_rresp;
  wire bist_axi_rlast;
  wire bist_axi_rvalid;
  wire bist_axi_rready;

  // APB, interrupt and fault of the BIST controller
  wire bist_apb_psel;
  wire bist_apb_penable;
  wire bist_apb_pwrite;
  wire [11:0] bist_apb_paddr;
  wire [31:0] bist_apb_pwdata;
  wire [3:0] bist_apb_pstrb;
  wire [2:0] bist_apb_pprot;
  wire bist_apb_pready;
  wire [31:0] bist_apb_prdata;
  wire bist_apb_pslverr;
  wire bist_irq;
  wire [1:0] bist_fault;

  cpo_bist_top bist (
      .clk(clk),
      .rst_n(rst_n),
      .core_test_mode(core_test_mode),
      .core_scan_en(core_scan_en),
      .core_clk_en(core_clk_en),
      .core_scan_in(core_scan_in),
      .core_scan_out(core_scan_out),
      .core_reset(core_reset),
      .offline_req(offline_req),
      .offline_ack(offline_ack),
      .offline_deny(offline_deny),
      .m_axi_arid(bist_axi_arid),
      .m_axi_araddr(bist_axi_araddr),
      .m_axi_arlen(bist_axi_arlen),
      .m_axi_arsize(bist_axi_arsize),
      .m_axi_arburst(bist_axi_arburst),
      .m_axi_arlock(bist_axi_arlock),
      .m_axi_arcache(bist_axi_arcache),
      .m_axi_arprot(bist_axi_arprot),
      .m_axi_arvalid(bist_axi_arvalid),
      .m_axi_arready(bist_axi_arready),
      .m_axi_rid(bist_axi_rid),
      .m_axi_rdata(bist_axi_rdata),
      .m_axi_rresp(bist_axi_rresp),
      .m_axi_rlast(bist_axi_rlast),
      .m_axi_rvalid(bist_axi_rvalid),
      .m_axi_rready(bist_axi_rready),
      .s_apb_psel(bist_apb_psel),
      .s_apb_penable(bist_apb_penable),
      .s_apb_pwrite(bist_apb_pwrite),
      .s_apb_paddr(bist_apb_paddr),
      .s_apb_pwdata(bist_apb_pwdata),
      .s_apb_pstrb(bist_apb_pstrb),
      .s_apb_pprot(bist_apb_pprot),
      .s_apb_pready(bist_apb_pready),
      .s_apb_prdata(bist_apb_prdata),
      .s_apb_pslverr(bist_apb_pslverr),
      .irq_o(bist_irq),
      .fault_o(bist_fault)
  );

  // Scan chain shapes and injected scan faults, per core
  reg [64*`TB_LEN_W-1:0] scan_lengths[0:3];
  reg [5:0] scan_fault_kind[0:3];
  reg [11:0] scan_fault_chain[0:3];
  reg [2*`TB_DEPTH_W-1:0] scan_fault_flop[0:3];
  reg [1:0] scan_fault_value[0:3];

  // Each core is a functional model on the Chirripo-DCLS ports and a scan model on the test
  // port. The two cores of a pair answer the state port with different latencies.
  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : core_slot
      localparam [1:0] INDEX = c;
      localparam [2:0] LATENCY = (c == 0) ? 3'd2 : (c == 1) ? 3'd3 : (c == 2) ? 3'd1 : 3'd4;

      tb_core core (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .core_index(INDEX),
          .st_latency(LATENCY),
          .m_axi_awid(s_axi_awid[c*`CPO_ID_W+:`CPO_ID_W]),
          .m_axi_awaddr(s_axi_awaddr[c*`CPO_ADDR_W+:`CPO_ADDR_W]),
          .m_axi_awlen(s_axi_awlen[c*`CPO_LEN_W+:`CPO_LEN_W]),
          .m_axi_awsize(s_axi_awsize[c*`CPO_SIZE_W+:`CPO_SIZE_W]),
          .m_axi_awburst(s_axi_awburst[c*`CPO_BURST_W+:`CPO_BURST_W]),
          .m_axi_awlock(s_axi_awlock[c]),
          .m_axi_awcache(s_axi_awcache[c*`CPO_CACHE_W+:`CPO_CACHE_W]),
          .m_axi_awprot(s_axi_awprot[c*`CPO_PROT_W+:`CPO_PROT_W]),
          .m_axi_awvalid(s_axi_awvalid[c]),
          .m_axi_awready(s_axi_awready[c]),
          .m_axi_wdata(s_axi_wdata[c*`CPO_DATA_W+:`CPO_DATA_W]),
          .m_axi_wstrb(s_axi_wstrb[c*`CPO_STRB_W+:`CPO_STRB_W]),
          .m_axi_wlast(s_axi_wlast[c]),
          .m_axi_wvalid(s_axi_wvalid[c]),
          .m_axi_wready(s_axi_wready[c]),
          .m_axi_bid(s_axi_bid[c*`CPO_ID_W+:`CPO_ID_W]),
          .m_axi_bresp(s_axi_bresp[c*`CPO_RESP_W+:`CPO_RESP_W]),
          .m_axi_bvalid(s_axi_bvalid[c]),
          .m_axi_bready(s_axi_bready[c]),
          .m_axi_arid(s_axi_arid[c*`CPO_ID_W+:`CPO_ID_W]),
          .m_axi_araddr(s_axi_araddr[c*`CPO_ADDR_W+:`CPO_ADDR_W]),
          .m_axi_arlen(s_axi_arlen[c*`CPO_LEN_W+:`CPO_LEN_W]),
          .m_axi_arsize(s_axi_arsize[c*`CPO_SIZE_W+:`CPO_SIZE_W]),
          .m_axi_arburst(s_axi_arburst[c*`CPO_BURST_W+:`CPO_BURST_W]),
          .m_axi_arlock(s_axi_arlock[c]),
          .m_axi_arcache(s_axi_arcache[c*`CPO_CACHE_W+:`CPO_CACHE_W]),
          .m_axi_arprot(s_axi_arprot[c*`CPO_PROT_W+:`CPO_PROT_W]),
          .m_axi_arvalid(s_axi_arvalid[c]),
          .m_axi_arready(s_axi_arready[c]),
          .m_axi_rid(s_axi_rid[c*`CPO_ID_W+:`CPO_ID_W]),
          .m_axi_rdata(s_axi_rdata[c*`CPO_DATA_W+:`CPO_DATA_W]),
          .m_axi_rresp(s_axi_rresp[c*`CPO_RESP_W+:`CPO_RESP_W]),
          .m_axi_rlast(s_axi_rlast[c]),
          .m_axi_rvalid(s_axi_rvalid[c]),
          .m_axi_rready(s_axi_rready[c]),
          .ret_valid(core_ret_valid[c*`CPO_RET_SLOTS+:`CPO_RET_SLOTS]),
          .ret_pc(core_ret_pc[c*`CPO_RET_SLOTS*`CPO_RET_PC_W+:`CPO_RET_SLOTS*`CPO_RET_PC_W]),
          .ret_insn(core_ret_insn[c*`CPO_RET_SLOTS*`CPO_RET_INSN_W+:`CPO_RET_SLOTS*`CPO_RET_INSN_W]),
          .ret_rd(core_ret_rd[c*`CPO_RET_SLOTS*`CPO_RET_RD_W+:`CPO_RET_SLOTS*`CPO_RET_RD_W]),
          .ret_wen(core_ret_wen[c*`CPO_RET_SLOTS+:`CPO_RET_SLOTS]),
          .ret_wdata(core_ret_wdata[c*`CPO_RET_SLOTS*`CPO_RET_DATA_W+:`CPO_RET_SLOTS*`CPO_RET_DATA_W]),
          .drain_req(core_drain_req[c]),
          .drain_ack(core_drain_ack[c]),
          .flush_req(core_flush_req[c]),
          .flush_ack(core_flush_ack[c]),
          .st_valid(core_st_valid[c]),
          .st_ready(core_st_ready[c]),
          .st_write(core_st_write[c]),
          .st_addr(core_st_addr[c*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W]),
          .st_wdata(core_st_wdata[c*`CPO_ST_DATA_W+:`CPO_ST_DATA_W]),
          .st_rvalid(core_st_rvalid[c]),
          .st_rdata(core_st_rdata[c*`CPO_ST_DATA_W+:`CPO_ST_DATA_W]),
          .irq(core_irq_o[c*`CPO_IRQ_W+:`CPO_IRQ_W])
      );

      tb_bist_core scan (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .core_index(INDEX),
          .lengths(scan_lengths[c]),
          .fault_kind(scan_fault_kind[c]),
          .fault_chain(scan_fault_chain[c]),
          .fault_flop(scan_fault_flop[c]),
          .fault_value(scan_fault_value[c]),
          .offline(offline_ack[c]),
          .test_mode(core_test_mode[c]),
          .scan_en(core_scan_en[c]),
          .clk_en(core_clk_en[c]),
          .scan_in(core_scan_in[c*64+:64]),
          .core_reset(core_reset[c]),
          .scan_out(core_scan_out[c*64+:64])
      );

      // Hold the functional model in its own reset while the core is under test, with its
      // outputs toggling as scan shifting drives them, and reset it with core_reset. The
      // levels are copied at the falling edge, so the model sees each cycle's value at the
      // edge that closes the cycle.
      always @(negedge clk) begin : hold
        core.core_reset = core_test_mode[c] === 1'b1 || core_reset[c] === 1'b1;
        core.scramble = core_test_mode[c] === 1'b1;
      end
    end
  endgenerate

  // Fabric memories and reference models
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : pair_slot
      localparam [0:0] INDEX = p;

      tb_axi_mem mem (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .port_index(INDEX),
          .s_axi_awid(m_axi_awid[p*`CPO_FID_W+:`CPO_FID_W]),
          .s_axi_awaddr(m_axi_awaddr[p*`CPO_ADDR_W+:`CPO_ADDR_W]),
          .s_axi_awlen(m_axi_awlen[p*`CPO_LEN_W+:`CPO_LEN_W]),
          .s_axi_awsize(m_axi_awsize[p*`CPO_SIZE_W+:`CPO_SIZE_W]),
          .s_axi_awburst(m_axi_awburst[p*`CPO_BURST_W+:`CPO_BURST_W]),
          .s_axi_awlock(m_axi_awlock[p]),
          .s_axi_awcache(m_axi_awcache[p*`CPO_CACHE_W+:`CPO_CACHE_W]),
          .s_axi_awprot(m_axi_awprot[p*`CPO_PROT_W+:`CPO_PROT_W]),
          .s_axi_awvalid(m_axi_awvalid[p]),
          .s_axi_awready(m_axi_awready[p]),
          .s_axi_wdata(m_axi_wdata[p*`CPO_DATA_W+:`CPO_DATA_W]),
          .s_axi_wstrb(m_axi_wstrb[p*`CPO_STRB_W+:`CPO_STRB_W]),
          .s_axi_wlast(m_axi_wlast[p]),
          .s_axi_wvalid(m_axi_wvalid[p]),
          .s_axi_wready(m_axi_wready[p]),
          .s_axi_bid(m_axi_bid[p*`CPO_FID_W+:`CPO_FID_W]),
          .s_axi_bresp(m_axi_bresp[p*`CPO_RESP_W+:`CPO_RESP_W]),
          .s_axi_bvalid(m_axi_bvalid[p]),
          .s_axi_bready(m_axi_bready[p]),
          .s_axi_arid(m_axi_arid[p*`CPO_FID_W+:`CPO_FID_W]),
          .s_axi_araddr(m_axi_araddr[p*`CPO_ADDR_W+:`CPO_ADDR_W]),
          .s_axi_arlen(m_axi_arlen[p*`CPO_LEN_W+:`CPO_LEN_W]),
          .s_axi_arsize(m_axi_arsize[p*`CPO_SIZE_W+:`CPO_SIZE_W]),
          .s_axi_arburst(m_axi_arburst[p*`CPO_BURST_W+:`CPO_BURST_W]),
          .s_axi_arlock(m_axi_arlock[p]),
          .s_axi_arcache(m_axi_arcache[p*`CPO_CACHE_W+:`CPO_CACHE_W]),
          .s_axi_arprot(m_axi_arprot[p*`CPO_PROT_W+:`CPO_PROT_W]),
          .s_axi_arvalid(m_axi_arvalid[p]),
          .s_axi_arready(m_axi_arready[p]),
          .s_axi_rid(m_axi_rid[p*`CPO_FID_W+:`CPO_FID_W]),
          .s_axi_rdata(m_axi_rdata[p*`CPO_DATA_W+:`CPO_DATA_W]),
          .s_axi_rresp(m_axi_rresp[p*`CPO_RESP_W+:`CPO_RESP_W]),
          .s_axi_rlast(m_axi_rlast[p]),
          .s_axi_rvalid(m_axi_rvalid[p]),
          .s_axi_rready(m_axi_rready[p])
      );

      tb_ref ref_model (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .pair_index(INDEX),
          .s_axi_awid(s_axi_awid),
          .s_axi_awaddr(s_axi_awaddr),
          .s_axi_awlen(s_axi_awlen),
          .s_axi_awsize(s_axi_awsize),
          .s_axi_awburst(s_axi_awburst),
          .s_axi_awlock(s_axi_awlock),
          .s_axi_awcache(s_axi_awcache),
          .s_axi_awprot(s_axi_awprot),
          .s_axi_awvalid(s_axi_awvalid),
          .s_axi_awready(s_axi_awready),
          .s_axi_wdata(s_axi_wdata),
          .s_axi_wstrb(s_axi_wstrb),
          .s_axi_wlast(s_axi_wlast),
          .s_axi_wvalid(s_axi_wvalid),
          .s_axi_wready(s_axi_wready),
          .s_axi_arid(s_axi_arid),
          .s_axi_araddr(s_axi_araddr),
          .s_axi_arlen(s_axi_arlen),
          .s_axi_arsize(s_axi_arsize),
          .s_axi_arcache(s_axi_arcache),
          .s_axi_arvalid(s_axi_arvalid),
          .s_axi_arready(s_axi_arready),
          .s_axi_rid(s_axi_rid),
          .s_axi_rdata(s_axi_rdata),
          .s_axi_rlast(s_axi_rlast),
          .s_axi_rvalid(s_axi_rvalid),
          .s_axi_rready(s_axi_rready),
          .core_ret_valid(core_ret_valid),
          .core_ret_insn(core_ret_insn),
          .core_drain_req(core_drain_req),
          .core_flush_req(core_flush_req),
          .core_st_valid(core_st_valid),
          .core_st_ready(core_st_ready),
          .core_st_write(core_st_write),
          .core_st_addr(core_st_addr),
          .core_st_wdata(core_st_wdata),
          .core_st_rvalid(core_st_rvalid),
          .core_st_rdata(core_st_rdata),
          .m_axi_awid(m_axi_awid[p*`CPO_FID_W+:`CPO_FID_W]),
          .m_axi_awaddr(m_axi_awaddr[p*`CPO_ADDR_W+:`CPO_ADDR_W]),
          .m_axi_awlen(m_axi_awlen[p*`CPO_LEN_W+:`CPO_LEN_W]),
          .m_axi_awsize(m_axi_awsize[p*`CPO_SIZE_W+:`CPO_SIZE_W]),
          .m_axi_awburst(m_axi_awburst[p*`CPO_BURST_W+:`CPO_BURST_W]),
          .m_axi_awlock(m_axi_awlock[p]),
          .m_axi_awcache(m_axi_awcache[p*`CPO_CACHE_W+:`CPO_CACHE_W]),
          .m_axi_awprot(m_axi_awprot[p*`CPO_PROT_W+:`CPO_PROT_W]),
          .m_axi_awvalid(m_axi_awvalid[p]),
          .m_axi_awready(m_axi_awready[p]),
          .m_axi_wdata(m_axi_wdata[p*`CPO_DATA_W+:`CPO_DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[p*`CPO_STRB_W+:`CPO_STRB_W]),
          .m_axi_wlast(m_axi_wlast[p]),
          .m_axi_wvalid(m_axi_wvalid[p]),
          .m_axi_wready(m_axi_wready[p]),
          .m_axi_arid(m_axi_arid[p*`CPO_FID_W+:`CPO_FID_W]),
          .m_axi_arvalid(m_axi_arvalid[p]),
          .m_axi_arready(m_axi_arready[p])
      );
    end
  endgenerate

  // Pattern store of the BIST controller's read master
  tb_bist_mem patterns (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .arid(bist_axi_arid),
      .araddr(bist_axi_araddr),
      .arlen(bist_axi_arlen),
      .arsize(bist_axi_arsize),
      .arburst(bist_axi_arburst),
      .arlock(bist_axi_arlock),
      .arcache(bist_axi_arcache),
      .arprot(bist_axi_arprot),
      .arvalid(bist_axi_arvalid),
      .arready(bist_axi_arready),
      .rid(bist_axi_rid),
      .rdata(bist_axi_rdata),
      .rresp(bist_axi_rresp),
      .rlast(bist_axi_rlast),
      .rvalid(bist_axi_rvalid),
      .rready(bist_axi_rready)
  );

  // BIST settings of the next test, as the tests want them written
  reg [1:0] b_core;
  reg [1:0] b_mode;
  reg b_chain_first;
  reg [1:0] b_pulses;
  reg [3:0] b_settle;
  reg [4:0] b_divider;
  reg [3:0] b_init;
  reg [16:0] b_length;
  reg [24:0] b_patterns;
  reg [63:0] b_seed;
  reg [63:0] b_mask;
  reg [39:0] b_base;
  reg [63:0] b_expect;
  reg [4:0] b_offline_log;
  reg [4:0] b_fetch_log;

  // BIST reference model
  reg bist_ref_request;
  wire bist_ref_done;
  wire [63:0] bist_ref_signature;
  wire bist_ref_chain_failed;
  wire [5:0] bist_ref_fail_first;
  wire [6:0] bist_ref_fail_count;
  wire [35:0] bist_ref_beats;

  tb_bist_ref bist_ref (
      .request(bist_ref_request),
      .done(bist_ref_done),
      .lengths(scan_lengths[b_core]),
      .fault_kind(scan_fault_kind[b_core]),
      .fault_chain(scan_fault_chain[b_core]),
      .fault_flop(scan_fault_flop[b_core]),
      .fault_value(scan_fault_value[b_core]),
      .mode(b_mode),
      .chain_first(b_chain_first),
      .pulses(b_pulses),
      .init(b_init),
      .length(b_length),
      .patterns(b_patterns),
      .seed(b_seed),
      .mask(b_mask),
      .base(b_base),
      .data_seed(patterns.data_seed),
      .signature(bist_ref_signature),
      .chain_failed(bist_ref_chain_failed),
      .fail_first(bist_ref_fail_first),
      .fail_count(bist_ref_fail_count),
      .beats(bist_ref_beats)
  );

  // APB requesters, one a block
  reg apb_cmd_valid;
  reg apb_cmd_write;
  reg [11:0] apb_cmd_addr;
  reg [31:0] apb_cmd_wdata;
  reg [3:0] apb_cmd_strb;
  reg [1:0] apb_cmd_check;
  reg apb_cmd_compare;
  reg [31:0] apb_cmd_expect;
  reg [31:0] apb_cmd_mask;
  wire apb_done;
  wire [31:0] apb_rsp_rdata;
  wire apb_rsp_err;
  wire [63:0] apb_cycle;

  tb_cluster_apb #(
      .NAME("DCLS APB")
  ) dcls_apb (
      .clk(clk),
      .cycle(cycle),
      .cmd_valid(apb_cmd_valid),
      .cmd_write(apb_cmd_write),
      .cmd_addr(apb_cmd_addr),
      .cmd_wdata(apb_cmd_wdata),
      .cmd_strb(apb_cmd_strb),
      .cmd_check(apb_cmd_check),
      .cmd_compare(apb_cmd_compare),
      .cmd_expect(apb_cmd_expect),
      .cmd_mask(apb_cmd_mask),
      .done(apb_done),
      .rsp_rdata(apb_rsp_rdata),
      .rsp_err(apb_rsp_err),
      .rsp_cycle(apb_cycle),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .pready(s_apb_pready),
      .prdata(s_apb_prdata),
      .pslverr(s_apb_pslverr)
  );

  reg bist_cmd_valid;
  reg bist_cmd_write;
  reg [11:0] bist_cmd_addr;
  reg [31:0] bist_cmd_wdata;
  reg [3:0] bist_cmd_strb;
  reg [1:0] bist_cmd_check;
  reg bist_cmd_compare;
  reg [31:0] bist_cmd_expect;
  reg [31:0] bist_cmd_mask;
  wire bist_apb_done;
  wire [31:0] bist_rsp_rdata;
  wire bist_rsp_err;
  wire [63:0] bist_apb_cycle;

  tb_cluster_apb #(
      .NAME("BIST APB")
  ) bist_apb (
      .clk(clk),
      .cycle(cycle),
      .cmd_valid(bist_cmd_valid),
      .cmd_write(bist_cmd_write),
      .cmd_addr(bist_cmd_addr),
      .cmd_wdata(bist_cmd_wdata),
      .cmd_strb(bist_cmd_strb),
      .cmd_check(bist_cmd_check),
      .cmd_compare(bist_cmd_compare),
      .cmd_expect(bist_cmd_expect),
      .cmd_mask(bist_cmd_mask),
      .done(bist_apb_done),
      .rsp_rdata(bist_rsp_rdata),
      .rsp_err(bist_rsp_err),
      .rsp_cycle(bist_apb_cycle),
      .psel(bist_apb_psel),
      .penable(bist_apb_penable),
      .pwrite(bist_apb_pwrite),
      .paddr(bist_apb_paddr),
      .pwdata(bist_apb_pwdata),
      .pstrb(bist_apb_pstrb),
      .pprot(bist_apb_pprot),
      .pready(bist_apb_pready),
      .prdata(bist_apb_prdata),
      .pslverr(bist_apb_pslverr)
  );

  // Close each command half a cycle after its access phase
  always @(negedge clk) begin : apb_close
    if (apb_done) apb_cmd_valid = 1'b0;
    if (bist_apb_done) bist_cmd_valid = 1'b0;
  end

  tb_cluster_cov cov (
      .clk(clk),
      .rst_n(rst_n),
      .offline_req(offline_req),
      .offline_ack(offline_ack),
      .offline_deny(offline_deny),
      .core_test_mode(core_test_mode),
      .core_reset(core_reset),
      .bist_irq(bist_irq),
      .bist_fault(bist_fault),
      .dcls_fault(fault_o)
  );

  // Test state
  reg [8*40-1:0] test_name;
  reg [63:0] seed;
  reg finished;
  integer tb_errors;
  reg [8*128-1:0] tb_error_text;
  integer idle_cycles;
  reg [1:0] in_lock;

  // Helper service request
  reg svc_valid;
  reg [4:0] svc_op;
  integer svc_arg[0:3];
  reg [31:0] svc_result;

  // Release cycles of each pair, for the lock entry helper
  reg [63:0] release_cycle[0:1];
  reg [63:0] checker_release_cycle[0:1];
  reg [3:0] last_drain_req;

  task automatic test_end(input pass, input [8*128-1:0] reason);
    begin
      if (!finished) begin
        finished = 1'b1;
        if (pass && tb_errors == 0) $display("PASS %0s", test_name);
        else if (pass) $display("FAIL %0s: %0s", test_name, tb_error_text);
        else $display("FAIL %0s: %0s", test_name, reason);
        $finish;
      end
    end
  endtask

  task automatic fail(input [8*128-1:0] reason);
    test_end(1'b0, reason);
  endtask

  task automatic note(input [8*128-1:0] text);
    $display("[%0d] %0s: %0s", cycle, test_name, text);
  endtask

  task automatic tb_error(input [8*128-1:0] text);
    begin
      if (tb_errors == 0) tb_error_text = text;
      tb_errors = tb_errors + 1;
      $display("[%0d] tb ERROR: %0s", cycle, text);
    end
  endtask

  `include "tb_helpers.svh"
  `include "tb_service.svh"
  `include "tb_cluster_watch.svh"
  `include "tb_cluster_bist.svh"
  `include "tb_cluster_tests.svh"

  // Hand a composite helper to the helper service and wait for it to finish
  task automatic helper_call(input [4:0] op, input integer arg0, input integer arg1,
                             input integer arg2, input integer arg3);
    begin
      while (svc_valid === 1'b1) @(svc_valid);
      svc_op = op;
      svc_arg[0] = arg0;
      svc_arg[1] = arg1;
      svc_arg[2] = arg2;
      svc_arg[3] = arg3;
      svc_valid = 1'b1;
      wait (!svc_valid);
    end
  endtask

  // Run the shared composite helpers in one process. Only those whose bodies the shared
  // helper file holds are served, and the cluster tests call their own checks directly.
  always begin : helper_service
    wait (svc_valid === 1'b1);
    case (svc_op)
      `TB_SVC_WAIT_MODE: wait_mode_body(svc_arg[0], svc_arg[1], svc_arg[2]);
      `TB_SVC_ENTER_LOCK: enter_lock_body(svc_arg[0], svc_arg[1], svc_arg[2], svc_arg[3]);
      `TB_SVC_EXIT_LOCK: exit_lock_body(svc_arg[0]);
      `TB_SVC_SETUP_BOOT: setup_boot_body(svc_arg[0]);
      `TB_SVC_REG_REFUSED: reg_refused_body(svc_arg[0], svc_arg[1], svc_arg[2]);
      `TB_SVC_HALT_ALL: halt_all_body();
      `TB_SVC_WAIT_QUIET: wait_quiet_body(svc_arg[0]);
      `TB_SVC_WAIT_FABRIC_IDLE: wait_fabric_idle_body(svc_arg[0]);
      default: fail("a helper that the cluster testbench does not serve was called");
    endcase
    svc_valid = 1'b0;
  end

  // Collect model errors
  always @(posedge clk) begin : collect_errors
    if (!finished) begin
      if (core_slot[0].core.error_count != 0) fail(core_slot[0].core.error_text);
      if (core_slot[1].core.error_count != 0) fail(core_slot[1].core.error_text);
      if (core_slot[2].core.error_count != 0) fail(core_slot[2].core.error_text);
      if (core_slot[3].core.error_count != 0) fail(core_slot[3].core.error_text);
      if (core_slot[0].scan.error_count != 0) fail(core_slot[0].scan.error_text);
      if (core_slot[1].scan.error_count != 0) fail(core_slot[1].scan.error_text);
      if (core_slot[2].scan.error_count != 0) fail(core_slot[2].scan.error_text);
      if (core_slot[3].scan.error_count != 0) fail(core_slot[3].scan.error_text);
      if (pair_slot[0].mem.error_count != 0) fail(pair_slot[0].mem.error_text);
      if (pair_slot[1].mem.error_count != 0) fail(pair_slot[1].mem.error_text);
      if (pair_slot[0].ref_model.error_count != 0) fail(pair_slot[0].ref_model.error_text);
      if (pair_slot[1].ref_model.error_count != 0) fail(pair_slot[1].ref_model.error_text);
      if (patterns.error_count != 0) fail(patterns.error_text);
      if (dcls_apb.error_count != 0) fail(dcls_apb.error_text);
      if (bist_apb.error_count != 0) fail(bist_apb.error_text);
      if (tb_errors > 20) fail(tb_error_text);
    end
  end

  // Watchdog
  always @(posedge clk) begin : watchdog
    if (!rst_n || core_ret_valid != '0 || (m_axi_awvalid & m_axi_awready) != 2'b00 ||
        (m_axi_wvalid & m_axi_wready) != 2'b00 || (m_axi_rvalid & m_axi_rready) != 2'b00 ||
        (core_st_valid & core_st_ready) != 4'd0 || (core_scan_en & core_clk_en) != 4'd0)
      idle_cycles = 0;
    else idle_cycles = idle_cycles + 1;
    if (idle_cycles > WATCHDOG_IDLE) fail("watchdog, nothing completed for 100000 cycles");
    if (cycle > WATCHDOG_TOTAL) fail("watchdog, the test ran past 2000000 cycles");
  end

  // Release cycles of the primary and the checker of each pair
  always @(posedge clk) begin : release_monitor
    integer pair;
    if (!rst_n) last_drain_req = 4'd0;
    else begin
      for (pair = 0; pair < 2; pair = pair + 1) begin
        if (!core_drain_req[pair*2] && last_drain_req[pair*2]) release_cycle[pair] = cycle;
        if (!core_drain_req[pair*2+1] && last_drain_req[pair*2+1])
          checker_release_cycle[pair] = cycle;
      end
      last_drain_req = core_drain_req;
    end
  end

  // Run the named test
  initial begin : main
    reg found;
    finished = 1'b0;
    tb_errors = 0;
    tb_error_text = "";
    idle_cycles = 0;
    in_lock = 2'b00;
    release_cycle[0] = 64'd0;
    release_cycle[1] = 64'd0;
    checker_release_cycle[0] = 64'd0;
    checker_release_cycle[1] = 64'd0;
    last_drain_req = 4'd0;
    rst_n = 1'b0;
    irq_i = '0;
    offline_want = 4'd0;
    offline_expect = '0;
    offline_drain_log = {4{5'd16}};
    offline_flush_log = {4{5'd16}};
    apb_cmd_valid = 1'b0;
    bist_cmd_valid = 1'b0;
    svc_valid = 1'b0;
    bist_ref_request = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cluster_split_pair0";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'd1;
    $display("TEST %0s seed %0d", test_name, seed);

    // Set the pattern store after its own initial values are in
    #1;
    patterns.random_state = mix64(seed ^ 64'h3E3);
    patterns.data_seed = mix64(seed ^ 64'hDA7A);
    bist_defaults();
    start_test(1'b0);
    run_cluster_test(found);
    if (!found) fail("unknown test name");
    test_end(1'b1, "");
  end

endmodule
