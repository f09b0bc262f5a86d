// Logic BIST netlist reset from unknown state

`include "cpo_bist_defs.vh"

module gls_bist_reset;

  localparam UNKNOWN_INPUT_CYCLES = 4;
  localparam QUIET_RESET_CYCLES = 4;
  localparam OPEN_CYCLES = 16;
  localparam OUTPUTS = 12;
  localparam CORES = `CPO_BIST_CORES;
  localparam SCAN_BITS = `CPO_BIST_CORES * `CPO_BIST_CHAINS;

  reg clk;
  reg rst_n;
  wire [CORES-1:0] core_test_mode;
  wire [CORES-1:0] core_scan_en;
  wire [CORES-1:0] core_clk_en;
  wire [SCAN_BITS-1:0] core_scan_in;
  reg [SCAN_BITS-1:0] core_scan_out;
  wire [CORES-1:0] core_reset;
  wire [CORES-1:0] offline_req;
  reg [CORES-1:0] offline_ack;
  reg [CORES-1:0] offline_deny;
  wire [`CPO_BIST_ID_W-1:0] m_axi_arid;
  wire [`CPO_BIST_ADDR_W-1:0] m_axi_araddr;
  wire [`CPO_BIST_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  reg m_axi_arready;
  reg [`CPO_BIST_ID_W-1:0] m_axi_rid;
  reg [`CPO_BIST_DATA_W-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr;
  reg [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata;
  reg [`CPO_BIST_APB_DATA_W/8-1:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq_o;
  wire [1:0] fault_o;

  cpo_bist_top dut (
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
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq_o(irq_o),
      .fault_o(fault_o)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer errors;
  integer cycle;
  reg [8*24-1:0] phase;
  reg check_apb;
  reg in_reset;
  reg reported[0:OUTPUTS-1];

  // Check one output, naming its unknown bits or its wrong value
  task automatic check_output(input integer index, input [8*16-1:0] name,
                              input [SCAN_BITS-1:0] value, input integer width,
                              input value_defined, input [SCAN_BITS-1:0] expected);
    integer bit_index;
    integer unknown_bits;
    string bits;
    reg [SCAN_BITS-1:0] mask;
    begin
      mask = {SCAN_BITS{1'b0}};
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) mask[bit_index] = 1'b1;
      bits = "";
      unknown_bits = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
          if (unknown_bits <= 16) bits = {bits, $sformatf(" %0d", bit_index)};
        end
      if (unknown_bits != 0) begin
        errors = errors + 1;
        if (!reported[index]) begin
          $display("[%0s, cycle %0d] %0s is X in %0d bits:%0s%0s", phase, cycle, name,
                   unknown_bits, bits, unknown_bits > 16 ? " ..." : "");
          reported[index] = 1'b1;
        end
      end else if (value_defined && (value & mask) !== (expected & mask)) begin
        errors = errors + 1;
        if (!reported[index]) begin
          $display("[%0s, cycle %0d] %0s is %0h, expected %0h", phase, cycle, name, value & mask,
                   expected & mask);
          reported[index] = 1'b1;
        end
      end
    end
  endtask

  // Check every control output against its reset or idle value
  task automatic check_outputs;
    reg ready_expected;
    begin
      ready_expected = !in_reset;
      check_output(0, "offline_req", offline_req, CORES, 1'b1, 0);
      check_output(1, "core_test_mode", core_test_mode, CORES, 1'b1, 0);
      check_output(2, "core_scan_en", core_scan_en, CORES, 1'b1, 0);
      check_output(3, "core_clk_en", core_clk_en, CORES, 1'b1, {CORES{1'b1}});
      check_output(4, "core_scan_in", core_scan_in, SCAN_BITS, 1'b1, 0);
      check_output(5, "core_reset", core_reset, CORES, 1'b1, 0);
      check_output(6, "m_axi_arvalid", m_axi_arvalid, 1, 1'b1, 0);
      check_output(7, "m_axi_rready", m_axi_rready, 1, 1'b1, ready_expected);
      check_output(8, "s_apb_pready", s_apb_pready, 1, 1'b1, ready_expected);
      check_output(9, "irq_o", irq_o, 1, 1'b1, 0);
      check_output(10, "fault_o", fault_o, 2, 1'b1, `CPO_BIST_FAULT_OK);
      if (check_apb) check_output(11, "s_apb_pslverr", s_apb_pslverr, 1, 1'b0, 0);
    end
  endtask

  // Hold the handshakes idle and leave every data input unknown
  task automatic quiet_inputs;
    begin
      offline_ack = '0;
      offline_deny = '0;
      m_axi_arready = 1'b0;
      m_axi_rvalid = 1'b0;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  `include "gls_reset_run.svh"

  initial begin
    // Number the first cycle after reset 1
    run_reset_phases("gls_bist_reset", 1);
    $finish;
  end

endmodule
