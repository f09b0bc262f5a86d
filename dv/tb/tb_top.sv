// Chirripo-DCLS top-level testbench

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_top;

  `include "tb_func.svh"

  localparam WATCHDOG_IDLE = 100000;
  localparam WATCHDOG_TOTAL = 4000000;
  localparam HISTORY = 65536;

  // Clock, reset and cycle count
  reg clk;
  reg rst_n;
  reg [63:0] cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= !rst_n ? 64'd0 : cycle + 64'd1;

  // Core ports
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

  // Offline handshake
  wire [3:0] offline_req;
  wire [3:0] offline_ack;
  wire [3:0] offline_deny;
  reg [3:0] offline_want;
  reg [3:0] offline_check;
  reg [2*4-1:0] offline_expect;
  reg [5*4-1:0] offline_drain_log;
  reg [5*4-1:0] offline_flush_log;
  reg [3:0] offline_hold;
  wire [63:0] offline_seen_at[0:3];
  wire [63:0] offline_drain_at[0:3];
  wire [63:0] offline_flush_at[0:3];
  wire [63:0] offline_ack_at[0:3];
  wire [63:0] offline_deny_at[0:3];
  wire [63:0] offline_drop_at[0:3];
  wire [2:0] offline_state[0:3];
  wire [3:0] offline_timed_out;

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

  // APB and fault
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [`CPO_APB_ADDR_W-1:0] s_apb_paddr;
  reg [`CPO_APB_DATA_W-1:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [`CPO_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire [1:0] fault_o;

  `include "tb_dut.svh"

  // Core models, whose two cores of a pair answer the state port with different latencies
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

      tb_offline offline (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .core_index(INDEX),
          .want(offline_want[c]),
          .req(offline_req[c]),
          .check_protocol(offline_check[c]),
          .expect_outcome(offline_expect[c*2+:2]),
          .drain_log(offline_drain_log[c*5+:5]),
          .flush_log(offline_flush_log[c*5+:5]),
          .hold_drain(offline_hold[c]),
          .ack(offline_ack[c]),
          .deny(offline_deny[c]),
          .drain_req(core_drain_req[c]),
          .drain_ack(core_drain_ack[c]),
          .flush_req(core_flush_req[c]),
          .flush_ack(core_flush_ack[c]),
          .st_valid(core_st_valid[c]),
          .awready(s_axi_awready[c]),
          .wready(s_axi_wready[c]),
          .arready(s_axi_arready[c]),
          .bvalid(s_axi_bvalid[c]),
          .rvalid(s_axi_rvalid[c]),
          .seen_at(offline_seen_at[c]),
          .drain_seen_at(offline_drain_at[c]),
          .flush_seen_at(offline_flush_at[c]),
          .ack_at(offline_ack_at[c]),
          .deny_at(offline_deny_at[c]),
          .drop_at(offline_drop_at[c]),
          .state(offline_state[c]),
          .timed_out(offline_timed_out[c])
      );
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

  tb_cov cov (
      .clk(clk),
      .rst_n(rst_n),
      .core_drain_req(core_drain_req),
      .core_flush_req(core_flush_req),
      .core_st_valid(core_st_valid),
      .core_st_ready(core_st_ready),
      .core_st_write(core_st_write),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bresp(m_axi_bresp),
      .s_axi_awready(s_axi_awready),
      .s_axi_awvalid(s_axi_awvalid),
      .offline_req(offline_req),
      .offline_ack(offline_ack),
      .offline_deny(offline_deny),
      .fault_o(fault_o)
  );

  // Test state
  reg [8*40-1:0] test_name;
  reg [63:0] seed;
  reg finished;
  integer tb_errors;
  reg [8*128-1:0] tb_error_text;
  integer idle_cycles;
  reg [63:0] apb_cycle;

  // APB command and response
  reg apb_cmd_valid;
  reg apb_cmd_write;
  reg [11:0] apb_cmd_addr;
  reg [31:0] apb_cmd_wdata;
  reg [3:0] apb_cmd_strb;
  reg [1:0] apb_cmd_check;
  reg apb_cmd_compare;
  reg [31:0] apb_cmd_expect;
  reg [31:0] apb_cmd_mask;
  reg [31:0] apb_rsp_rdata;
  reg apb_rsp_err;
  reg [1:0] apb_rsp_fault;
  reg [3:0] apb_rsp_drain;
  reg [1:0] apb_phase;
  reg reset_seen;
  reg reset_outputs_bad;
  reg first_cycle_ready_bad;
  reg second_cycle_ready_bad;
  reg [1:0] in_lock;
  reg check_device_pops;

  // Test groups
  localparam TEST_GROUPS = 13;
  reg tests_start;
  integer groups_done;
  integer tests_found;

  // Helper service request
  reg svc_valid;
  reg [4:0] svc_op;
  integer svc_arg[0:3];
  reg [31:0] svc_result;

  // Port-level history for the timing targets
  integer waits_cum[0:2*HISTORY-1];
  integer waits_total[0:1];
  reg [63:0] release_cycle[0:1];
  reg [63:0] checker_release_cycle[0:1];
  reg [63:0] release_history[0:31];
  reg [63:0] both_release_cycle[0:1];
  reg [63:0] drain_rise_cycle[0:1];
  reg [63:0] flush_rise_cycle[0:1];
  integer release_count[0:1];
  reg [63:0] fault_cycle;
  reg [63:0] fault_ok_cycle;
  reg [63:0] irq_seen_cycle[0:3];
  reg irq_watch;
  reg [3:0] last_drain_req;
  reg [3:0] last_flush_req;
  reg [1:0] last_fault;
  integer restores[0:1];

  // Finish the test exactly once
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
  `include "tb_tests.svh"

  // Start every test group at once. Each group runs the named test or returns at once, and each
  // runs in a process of its own so that the simulator compiles the groups as separate functions.
  `define TB_TEST_GROUP(name) \
  initial begin : name``_tests \
    reg found; \
    wait (tests_start === 1'b1); \
    run_``name``_test(found); \
    if (found) tests_found = tests_found + 1; \
    groups_done = groups_done + 1; \
  end

  `TB_TEST_GROUP(base)
  `TB_TEST_GROUP(epoch)
  `TB_TEST_GROUP(log)
  `TB_TEST_GROUP(review)
  `TB_TEST_GROUP(extra)
  `TB_TEST_GROUP(cover)
  `TB_TEST_GROUP(rules)
  `TB_TEST_GROUP(device)
  `TB_TEST_GROUP(faultpath)
  `TB_TEST_GROUP(faultread)
  `TB_TEST_GROUP(offline)
  `TB_TEST_GROUP(bootbusy)
  `TB_TEST_GROUP(mends)

  // Hand a composite helper to the helper service and wait for it to finish
  task automatic helper_call(input [4:0] op, input integer arg0, input integer arg1,
                             input integer arg2, input integer arg3);
    begin
      // Queue behind a call from another fork branch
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

  // Run the composite helpers in one process. Verilator inlines a task at every call site, and
  // the tests call these helpers hundreds of times, so running each body here keeps the
  // compiled test function small.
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
        `TB_SVC_EXPECT_COUNTERS: expect_counters_body(svc_arg[0], svc_arg[1], svc_arg[2], svc_arg[3]);
        `TB_SVC_EXPECT_NO_FAULT: expect_no_fault_body(svc_arg[0]);
        `TB_SVC_WAIT_CHANGE: wait_change_body(svc_arg[0], svc_arg[1], svc_arg[2], svc_result);
        `TB_SVC_WAIT_INJECTION: wait_injection_body(svc_arg[0], svc_arg[1]);
        `TB_SVC_WAIT_FAULT: wait_fault_body(svc_arg[0]);
        `TB_SVC_CLEAR_FAULT: clear_fault_body(svc_arg[0]);
      default: fail("unknown helper service request");
    endcase
    svc_valid = 1'b0;
  end

  // Drive one APB transfer per command. Every access in the tests goes through this
  // process, because a task inlined at each call site made the compiled model too large.
  always @(posedge clk) begin : apb_driver
    case (apb_phase)
      2'd0:
      if (apb_cmd_valid) begin
        s_apb_psel <= 1'b1;
        s_apb_penable <= 1'b0;
        s_apb_pwrite <= apb_cmd_write;
        s_apb_paddr <= apb_cmd_addr;
        s_apb_pwdata <= apb_cmd_wdata;
        s_apb_pstrb <= apb_cmd_strb;
        apb_phase = 2'd1;
      end
      2'd1: begin
        s_apb_penable <= 1'b1;
        apb_phase = 2'd2;
      end
      default: begin
        if (s_apb_pready !== 1'b1) tb_error("PREADY low in an access phase");
        apb_rsp_rdata = s_apb_prdata;
        apb_rsp_err = s_apb_pslverr;
        apb_rsp_fault = fault_o;
        apb_rsp_drain = core_drain_req;
        apb_cycle = cycle;
        if (apb_cmd_check == `TB_APB_OKAY && apb_rsp_err !== 1'b0) begin
          $display("[%0d] %0s of 0x%08h at 0x%03h answered with PSLVERR", cycle,
                   apb_cmd_write ? "write" : "read", apb_cmd_wdata, apb_cmd_addr);
          tb_error("PSLVERR on a legal register access");
        end
        if (apb_cmd_check == `TB_APB_REFUSED && apb_rsp_err !== 1'b1) begin
          $display("[%0d] write of 0x%08h strobes %b to 0x%03h was not refused", cycle,
                   apb_cmd_wdata, apb_cmd_strb, apb_cmd_addr);
          tb_error("a write that the register file must refuse got no PSLVERR");
        end
        if (apb_cmd_compare && (apb_rsp_rdata & apb_cmd_mask) !== (apb_cmd_expect & apb_cmd_mask))
        begin
          $display("[%0d] 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", cycle,
                   apb_cmd_addr, apb_rsp_rdata, apb_cmd_expect, apb_cmd_mask);
          tb_error("a register reads a value other than expected");
        end
        s_apb_psel <= 1'b0;
        s_apb_penable <= 1'b0;
        apb_phase = 2'd0;
        apb_cmd_valid = 1'b0;
      end
    endcase
  end

  // Collect model errors
  always @(posedge clk) begin : collect_errors
    if (!finished) begin
      if (core_slot[0].core.error_count != 0) fail(core_slot[0].core.error_text);
      if (core_slot[1].core.error_count != 0) fail(core_slot[1].core.error_text);
      if (core_slot[2].core.error_count != 0) fail(core_slot[2].core.error_text);
      if (core_slot[3].core.error_count != 0) fail(core_slot[3].core.error_text);
      if (pair_slot[0].mem.error_count != 0) fail(pair_slot[0].mem.error_text);
      if (pair_slot[1].mem.error_count != 0) fail(pair_slot[1].mem.error_text);
      if (pair_slot[0].ref_model.error_count != 0) fail(pair_slot[0].ref_model.error_text);
      if (pair_slot[1].ref_model.error_count != 0) fail(pair_slot[1].ref_model.error_text);
      if (core_slot[0].offline.error_count != 0) fail(core_slot[0].offline.error_text);
      if (core_slot[1].offline.error_count != 0) fail(core_slot[1].offline.error_text);
      if (core_slot[2].offline.error_count != 0) fail(core_slot[2].offline.error_text);
      if (core_slot[3].offline.error_count != 0) fail(core_slot[3].offline.error_text);
    end
  end

  // Watchdog
  always @(posedge clk) begin : watchdog
    if (!rst_n || core_ret_valid != '0 || (m_axi_awvalid & m_axi_awready) != 2'b00 ||
        (m_axi_wvalid & m_axi_wready) != 2'b00 || (m_axi_rvalid & m_axi_rready) != 2'b00 ||
        (core_st_valid & core_st_ready) != 4'd0)
      idle_cycles = 0;
    else idle_cycles = idle_cycles + 1;
    if (idle_cycles > WATCHDOG_IDLE) fail("watchdog, nothing completed for 100000 cycles");
    if (cycle > WATCHDOG_TOTAL) fail("watchdog, the test ran past 4000000 cycles");
  end

  // Port monitors for the timing targets and the reset rules
  always @(posedge clk) begin : port_monitor
    integer pair;
    integer core;
    reg waiting;
    if (!rst_n) begin
      // Outputs settle one edge after reset is first sampled
      if (reset_seen) begin
        if (s_axi_awready != 4'd0 || s_axi_wready != 4'd0 || s_axi_arready != 4'd0 ||
            s_axi_bvalid != 4'd0 || s_axi_rvalid != 4'd0 || m_axi_awvalid != 2'd0 ||
            m_axi_wvalid != 2'd0 || m_axi_arvalid != 2'd0 || m_axi_bready != 2'd0 ||
            m_axi_rready != 2'd0 || s_apb_pready !== 1'b0 || core_drain_req != 4'd0 ||
            core_flush_req != 4'd0 || core_st_valid != 4'd0 || core_irq_o != '0 ||
            offline_ack != 4'd0 || offline_deny != 4'd0 || fault_o !== `CPO_FAULT_OK) begin
          if (!reset_outputs_bad) begin
            $display("[%0d] in reset: AWREADY %b WREADY %b ARREADY %b BVALID %b RVALID %b", cycle,
                     s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid);
            $display("[%0d] in reset: fabric AWVALID %b WVALID %b ARVALID %b BREADY %b RREADY %b",
                     cycle, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready);
            $display("[%0d] in reset: PREADY %b drain %b flush %b state %b irq %h fault_o %b", cycle,
                     s_apb_pready, core_drain_req, core_flush_req, core_st_valid, core_irq_o,
                     fault_o);
            $display("[%0d] in reset: offline ack %b deny %b", cycle, offline_ack, offline_deny);
          end
          reset_outputs_bad = 1'b1;
        end
      end
      reset_seen = 1'b1;
      last_drain_req = 4'd0;
      last_flush_req = 4'd0;
      last_fault = `CPO_FAULT_OK;
    end else begin
      reset_seen = 1'b0;

      // Check that the AXI ports stay shut in cycle 0 and are all open in cycle 1
      if (cycle == 64'd0 &&
          (s_axi_awready !== 4'h0 || s_axi_wready !== 4'h0 || s_axi_arready !== 4'h0 ||
           m_axi_bready !== 2'b00 || m_axi_rready !== 2'b00)) begin
        $display("[%0d] cycle 0: AWREADY %b WREADY %b ARREADY %b BREADY %b RREADY %b", cycle,
                 s_axi_awready, s_axi_wready, s_axi_arready, m_axi_bready, m_axi_rready);
        first_cycle_ready_bad = 1'b1;
      end
      if (cycle == 64'd1 &&
          (s_axi_awready !== 4'hF || s_axi_wready !== 4'hF || s_axi_arready !== 4'hF ||
           m_axi_bready !== 2'b11 || m_axi_rready !== 2'b11)) begin
        $display("[%0d] cycle 1: AWREADY %b WREADY %b ARREADY %b BREADY %b RREADY %b", cycle,
                 s_axi_awready, s_axi_wready, s_axi_arready, m_axi_bready, m_axi_rready);
        second_cycle_ready_bad = 1'b1;
      end
      if (fault_o !== `CPO_FAULT_OK && fault_o !== `CPO_FAULT_FATAL)
        tb_error("fault_o is not a valid dual-rail code");
      if (fault_o == `CPO_FAULT_FATAL && last_fault == `CPO_FAULT_OK) fault_cycle = cycle;
      if (fault_o == `CPO_FAULT_OK && last_fault == `CPO_FAULT_FATAL) fault_ok_cycle = cycle;
      last_fault = fault_o;
      for (pair = 0; pair < 2; pair = pair + 1) begin
        waiting = 1'b0;
        for (core = pair * 2; core < pair * 2 + 2; core = core + 1)
          if ((core_drain_req[core] && !core_drain_ack[core]) ||
              (core_flush_req[core] && !core_flush_ack[core]))
            waiting = 1'b1;
        if (waiting) waits_total[pair] = waits_total[pair] + 1;
        waits_cum[pair*HISTORY+cycle%HISTORY] = waits_total[pair];
        if (!core_drain_req[pair*2] && last_drain_req[pair*2]) begin
          release_cycle[pair] = cycle;
          release_history[pair*16+release_count[pair]%16] = cycle;
          release_count[pair] = release_count[pair] + 1;
        end
        if (!core_drain_req[pair*2+1] && last_drain_req[pair*2+1])
          checker_release_cycle[pair] = cycle;
        if (!core_drain_req[pair*2] && !core_drain_req[pair*2+1] &&
            (last_drain_req[pair*2] || last_drain_req[pair*2+1]))
          both_release_cycle[pair] = cycle;
        if (core_drain_req[pair*2] && !last_drain_req[pair*2]) drain_rise_cycle[pair] = cycle;
        if (core_flush_req[pair*2] && !last_flush_req[pair*2]) flush_rise_cycle[pair] = cycle;
        if (core_st_valid[pair*2] && core_st_ready[pair*2] && core_st_write[pair*2] &&
            core_st_addr[pair*2*10+:10] == 10'd0 && in_lock[pair])
          restores[pair] = restores[pair] + 1;
      end
      if (irq_watch)
        for (core = 0; core < 4; core = core + 1)
          if (core_irq_o[core*4] && irq_seen_cycle[core] == 64'hFFFF_FFFF_FFFF_FFFF)
            irq_seen_cycle[core] = cycle;
      last_drain_req = core_drain_req;
      last_flush_req = core_flush_req;
    end
  end

  // Waits of a pair in the cycles after 'from' up to and including 'to'
  function automatic integer waits_between(input integer pair, input [63:0] from, input [63:0] to);
    waits_between = waits_cum[pair*HISTORY+to%HISTORY] - waits_cum[pair*HISTORY+from%HISTORY];
  endfunction

  // First primary release of a pair after a cycle
  function automatic [63:0] release_after(input integer pair, input [63:0] since);
    integer index;
    begin
      release_after = 64'hFFFF_FFFF_FFFF_FFFF;
      for (index = 0; index < 16; index = index + 1)
        if (index < release_count[pair] && release_history[pair*16+index] > since &&
            release_history[pair*16+index] < release_after)
          release_after = release_history[pair*16+index];
    end
  endfunction

  // Run the named test
  initial begin : main
    integer index;
    finished = 1'b0;
    tb_errors = 0;
    tb_error_text = "";
    idle_cycles = 0;
    reset_seen = 1'b0;
    reset_outputs_bad = 1'b0;
    first_cycle_ready_bad = 1'b0;
    second_cycle_ready_bad = 1'b0;
    in_lock = 2'b00;
    check_device_pops = 1'b1;
    fault_cycle = 64'd0;
    fault_ok_cycle = 64'd0;
    irq_watch = 1'b0;
    for (index = 0; index < 2; index = index + 1) begin
      waits_total[index] = 0;
      release_cycle[index] = 64'd0;
      checker_release_cycle[index] = 64'd0;
      both_release_cycle[index] = 64'd0;
      drain_rise_cycle[index] = 64'd0;
      flush_rise_cycle[index] = 64'd0;
      release_count[index] = 0;
      restores[index] = 0;
    end
    for (index = 0; index < 2 * HISTORY; index = index + 1) waits_cum[index] = 0;
    for (index = 0; index < 4; index = index + 1) irq_seen_cycle[index] = 64'hFFFF_FFFF_FFFF_FFFF;
    rst_n = 1'b0;
    irq_i = '0;
    offline_want = 4'd0;
    offline_check = 4'hF;
    offline_expect = '0;
    offline_drain_log = {4{5'd16}};
    offline_flush_log = {4{5'd16}};
    offline_hold = 4'd0;
    apb_cmd_valid = 1'b0;
    svc_valid = 1'b0;
    tests_start = 1'b0;
    groups_done = 0;
    tests_found = 0;
    apb_phase = 2'd0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = 4'hF;
    s_apb_pprot = 3'b000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'd1;
    $display("TEST %0s seed %0d", test_name, seed);
    start_test(test_name == "random_state");
    tests_start = 1'b1;
    wait (groups_done == TEST_GROUPS);
    if (tests_found == 0) fail("unknown test name");
    final_checks(check_device_pops);
    test_end(1'b1, "");
  end

endmodule
