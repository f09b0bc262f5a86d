// Netlist reset from unknown state

`include "cpo_defs.vh"

module gls_reset;

  localparam UNKNOWN_INPUT_CYCLES = 4;
  localparam QUIET_RESET_CYCLES = 4;
  localparam OPEN_CYCLES = 16;
  localparam OUTPUTS = 19;

  reg clk;
  reg rst_n;
  reg [4*`CPO_ID_W-1:0] s_axi_awid;
  reg [4*`CPO_ADDR_W-1:0] s_axi_awaddr;
  reg [4*`CPO_LEN_W-1:0] s_axi_awlen;
  reg [4*`CPO_SIZE_W-1:0] s_axi_awsize;
  reg [4*`CPO_BURST_W-1:0] s_axi_awburst;
  reg [4-1:0] s_axi_awlock;
  reg [4*`CPO_CACHE_W-1:0] s_axi_awcache;
  reg [4*`CPO_PROT_W-1:0] s_axi_awprot;
  reg [4-1:0] s_axi_awvalid;
  wire [4-1:0] s_axi_awready;
  reg [4*`CPO_DATA_W-1:0] s_axi_wdata;
  reg [4*`CPO_STRB_W-1:0] s_axi_wstrb;
  reg [4-1:0] s_axi_wlast;
  reg [4-1:0] s_axi_wvalid;
  wire [4-1:0] s_axi_wready;
  wire [4*`CPO_ID_W-1:0] s_axi_bid;
  wire [4*`CPO_RESP_W-1:0] s_axi_bresp;
  wire [4-1:0] s_axi_bvalid;
  reg [4-1:0] s_axi_bready;
  reg [4*`CPO_ID_W-1:0] s_axi_arid;
  reg [4*`CPO_ADDR_W-1:0] s_axi_araddr;
  reg [4*`CPO_LEN_W-1:0] s_axi_arlen;
  reg [4*`CPO_SIZE_W-1:0] s_axi_arsize;
  reg [4*`CPO_BURST_W-1:0] s_axi_arburst;
  reg [4-1:0] s_axi_arlock;
  reg [4*`CPO_CACHE_W-1:0] s_axi_arcache;
  reg [4*`CPO_PROT_W-1:0] s_axi_arprot;
  reg [4-1:0] s_axi_arvalid;
  wire [4-1:0] s_axi_arready;
  wire [4*`CPO_ID_W-1:0] s_axi_rid;
  wire [4*`CPO_DATA_W-1:0] s_axi_rdata;
  wire [4*`CPO_RESP_W-1:0] s_axi_rresp;
  wire [4-1:0] s_axi_rlast;
  wire [4-1:0] s_axi_rvalid;
  reg [4-1:0] s_axi_rready;
  reg [4*`CPO_RET_SLOTS-1:0] core_ret_valid;
  reg [4*`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] core_ret_pc;
  reg [4*`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] core_ret_insn;
  reg [4*`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] core_ret_rd;
  reg [4*`CPO_RET_SLOTS-1:0] core_ret_wen;
  reg [4*`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] core_ret_wdata;
  wire [4-1:0] core_drain_req;
  reg [4-1:0] core_drain_ack;
  wire [4-1:0] core_flush_req;
  reg [4-1:0] core_flush_ack;
  wire [4-1:0] core_st_valid;
  reg [4-1:0] core_st_ready;
  wire [4-1:0] core_st_write;
  wire [4*`CPO_ST_ADDR_W-1:0] core_st_addr;
  wire [4*`CPO_ST_DATA_W-1:0] core_st_wdata;
  reg [4-1:0] core_st_rvalid;
  reg [4*`CPO_ST_DATA_W-1:0] core_st_rdata;
  reg [4*`CPO_IRQ_W-1:0] irq_i;
  reg [3:0] offline_req;
  wire [3:0] offline_ack;
  wire [3:0] offline_deny;
  wire [4*`CPO_IRQ_W-1:0] core_irq_o;
  wire [2*`CPO_FID_W-1:0] m_axi_awid;
  wire [2*`CPO_ADDR_W-1:0] m_axi_awaddr;
  wire [2*`CPO_LEN_W-1:0] m_axi_awlen;
  wire [2*`CPO_SIZE_W-1:0] m_axi_awsize;
  wire [2*`CPO_BURST_W-1:0] m_axi_awburst;
  wire [2-1:0] m_axi_awlock;
  wire [2*`CPO_CACHE_W-1:0] m_axi_awcache;
  wire [2*`CPO_PROT_W-1:0] m_axi_awprot;
  wire [2-1:0] m_axi_awvalid;
  reg [2-1:0] m_axi_awready;
  wire [2*`CPO_DATA_W-1:0] m_axi_wdata;
  wire [2*`CPO_STRB_W-1:0] m_axi_wstrb;
  wire [2-1:0] m_axi_wlast;
  wire [2-1:0] m_axi_wvalid;
  reg [2-1:0] m_axi_wready;
  reg [2*`CPO_FID_W-1:0] m_axi_bid;
  reg [2*`CPO_RESP_W-1:0] m_axi_bresp;
  reg [2-1:0] m_axi_bvalid;
  wire [2-1:0] m_axi_bready;
  wire [2*`CPO_FID_W-1:0] m_axi_arid;
  wire [2*`CPO_ADDR_W-1:0] m_axi_araddr;
  wire [2*`CPO_LEN_W-1:0] m_axi_arlen;
  wire [2*`CPO_SIZE_W-1:0] m_axi_arsize;
  wire [2*`CPO_BURST_W-1:0] m_axi_arburst;
  wire [2-1:0] m_axi_arlock;
  wire [2*`CPO_CACHE_W-1:0] m_axi_arcache;
  wire [2*`CPO_PROT_W-1:0] m_axi_arprot;
  wire [2-1:0] m_axi_arvalid;
  reg [2-1:0] m_axi_arready;
  reg [2*`CPO_FID_W-1:0] m_axi_rid;
  reg [2*`CPO_DATA_W-1:0] m_axi_rdata;
  reg [2*`CPO_RESP_W-1:0] m_axi_rresp;
  reg [2-1:0] m_axi_rlast;
  reg [2-1:0] m_axi_rvalid;
  wire [2-1:0] m_axi_rready;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [`CPO_APB_ADDR_W-1:0] s_apb_paddr;
  reg [`CPO_APB_DATA_W-1:0] s_apb_pwdata;
  reg [`CPO_APB_DATA_W/8-1:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [`CPO_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire [1:0] fault_o;

  `include "tb_dut.svh"

  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer errors;
  integer cycle;
  reg [8*24-1:0] phase;
  reg check_apb;
  reg in_reset;
  reg reported[0:OUTPUTS-1];

  // Check one output, naming every bit that is unknown
  task automatic check_output(input integer index, input [8*16-1:0] name, input [63:0] value,
                              input integer width, input defined_in_reset,
                              input [63:0] reset_value);
    integer bit_index;
    reg [8*160-1:0] bits;
    reg [8*8-1:0] text;
    reg [63:0] mask;
    begin
      mask = (64'd1 << width) - 64'd1;
      bits = "";
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          $sformat(text, " %0d", bit_index);
          bits = {bits, text};
        end
      if (bits != "") begin
        errors = errors + 1;
        if (!reported[index]) begin
          $display("[%0s, cycle %0d] %0s is X in bits%0s", phase, cycle, name, bits);
          reported[index] = 1'b1;
        end
      end else if (in_reset && defined_in_reset && (value & mask) !== (reset_value & mask)) begin
        errors = errors + 1;
        if (!reported[index]) begin
          $display("[%0s, cycle %0d] %0s is %0h in reset, expected %0h", phase, cycle, name,
                   value, reset_value);
          reported[index] = 1'b1;
        end
      end
    end
  endtask

  // Check every control output
  task automatic check_outputs;
    begin
      check_output(0, "s_axi_awready", s_axi_awready, 4, 1'b1, 0);
      check_output(1, "s_axi_wready", s_axi_wready, 4, 1'b1, 0);
      check_output(2, "s_axi_bvalid", s_axi_bvalid, 4, 1'b1, 0);
      check_output(3, "s_axi_arready", s_axi_arready, 4, 1'b1, 0);
      check_output(4, "s_axi_rvalid", s_axi_rvalid, 4, 1'b1, 0);
      check_output(5, "core_drain_req", core_drain_req, 4, 1'b1, 0);
      check_output(6, "core_flush_req", core_flush_req, 4, 1'b1, 0);
      check_output(7, "core_st_valid", core_st_valid, 4, 1'b1, 0);
      check_output(8, "core_irq_o", core_irq_o, 4 * `CPO_IRQ_W, 1'b1, 0);
      check_output(9, "m_axi_awvalid", m_axi_awvalid, 2, 1'b1, 0);
      check_output(10, "m_axi_wvalid", m_axi_wvalid, 2, 1'b1, 0);
      check_output(11, "m_axi_bready", m_axi_bready, 2, 1'b1, 0);
      check_output(12, "m_axi_arvalid", m_axi_arvalid, 2, 1'b1, 0);
      check_output(13, "m_axi_rready", m_axi_rready, 2, 1'b1, 0);
      check_output(14, "fault_o", fault_o, 2, 1'b1, `CPO_FAULT_OK);
      check_output(17, "offline_ack", offline_ack, 4, 1'b1, 0);
      check_output(18, "offline_deny", offline_deny, 4, 1'b1, 0);
      if (check_apb) begin
        check_output(15, "s_apb_pready", s_apb_pready, 1, 1'b0, 0);
        check_output(16, "s_apb_pslverr", s_apb_pslverr, 1, 1'b0, 0);
      end
    end
  endtask

  // Leave every data input unknown and hold the handshakes idle
  task automatic quiet_inputs;
    begin
      s_axi_awvalid = '0;
      s_axi_wvalid = '0;
      s_axi_bready = '0;
      s_axi_arvalid = '0;
      s_axi_rready = '0;
      core_ret_valid = '0;
      core_drain_ack = '0;
      core_flush_ack = '0;
      core_st_ready = '0;
      core_st_rvalid = '0;
      irq_i = '0;
      offline_req = '0;
      m_axi_awready = '0;
      m_axi_wready = '0;
      m_axi_bvalid = '0;
      m_axi_arready = '0;
      m_axi_rvalid = '0;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  `include "gls_reset_run.svh"

  initial begin
    run_reset_phases("gls_reset", 0);
    $finish;
  end

endmodule
