// Logic BIST controller testbench

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_bist_defs.svh"

module tb_bist;

  `include "tb_bist_func.svh"

  localparam P = `CPO_BIST_PIPE;
  localparam WATCHDOG_TOTAL = 3000000;

  // Clock, reset and cycle count
  reg clk;
  reg rst_n;
  reg [63:0] cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= !rst_n ? 64'd0 : cycle + 64'd1;

  // Core test ports
  wire [3:0] core_test_mode;
  wire [3:0] core_scan_en;
  wire [3:0] core_clk_en;
  wire [4*64-1:0] core_scan_in;
  wire [4*64-1:0] core_scan_out;
  wire [3:0] core_reset;
  wire [3:0] offline_req;
  wire [3:0] offline_ack;
  wire [3:0] offline_deny;

  // Pattern read port
  wire [5:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [5:0] m_axi_rid;
  wire [127:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire m_axi_rvalid;
  wire m_axi_rready;

  // APB, interrupt and fault
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [11:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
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

  // Core shapes and injected faults, per core
  reg [64*`TB_LEN_W-1:0] core_lengths[0:3];
  reg [5:0] fault_kind[0:3];
  reg [11:0] fault_chain[0:3];
  reg [2*`TB_DEPTH_W-1:0] fault_flop[0:3];
  reg [1:0] fault_value[0:3];

  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : core_slot
      tb_bist_core core (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle),
          .core_index(c[1:0]),
          .lengths(core_lengths[c]),
          .fault_kind(fault_kind[c]),
          .fault_chain(fault_chain[c]),
          .fault_flop(fault_flop[c]),
          .fault_value(fault_value[c]),
          .offline(offline_ack[c]),
          .test_mode(core_test_mode[c]),
          .scan_en(core_scan_en[c]),
          .clk_en(core_clk_en[c]),
          .scan_in(core_scan_in[c*64+:64]),
          .core_reset(core_reset[c]),
          .scan_out(core_scan_out[c*64+:64])
      );
    end
  endgenerate

  tb_bist_offline offline (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .offline_req(offline_req),
      .offline_ack(offline_ack),
      .offline_deny(offline_deny)
  );

  tb_bist_mem mem (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock(m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  // Settings of the next test, as the tests want them written
  reg [1:0] s_core;
  reg [1:0] s_mode;
  reg s_chain_first;
  reg [1:0] s_pulses;
  reg [3:0] s_settle;
  reg [4:0] s_divider;
  reg [3:0] s_init;
  reg [16:0] s_length;
  reg [24:0] s_patterns;
  reg [63:0] s_seed;
  reg [63:0] s_mask;
  reg [39:0] s_base;
  reg [63:0] s_expect;
  reg [4:0] s_offline_log;
  reg [4:0] s_fetch_log;

  // Reference model
  reg ref_request;
  wire ref_done;
  wire [63:0] ref_signature;
  wire ref_chain_failed;
  wire [5:0] ref_fail_first;
  wire [6:0] ref_fail_count;
  wire [35:0] ref_beats;

  tb_bist_ref ref_model (
      .request(ref_request),
      .done(ref_done),
      .lengths(core_lengths[s_core]),
      .fault_kind(fault_kind[s_core]),
      .fault_chain(fault_chain[s_core]),
      .fault_flop(fault_flop[s_core]),
      .fault_value(fault_value[s_core]),
      .mode(s_mode),
      .chain_first(s_chain_first),
      .pulses(s_pulses),
      .init(s_init),
      .length(s_length),
      .patterns(s_patterns),
      .seed(s_seed),
      .mask(s_mask),
      .base(s_base),
      .data_seed(mem.data_seed),
      .signature(ref_signature),
      .chain_failed(ref_chain_failed),
      .fail_first(ref_fail_first),
      .fail_count(ref_fail_count),
      .beats(ref_beats)
  );

  // Test bookkeeping
  reg [8*64-1:0] test_name;
  reg [63:0] seed;
  reg [63:0] random_state;
  reg finished;
  integer tb_errors;
  reg [8*160-1:0] tb_error_text;
  reg [31:0] test_count;

  task automatic test_end(input pass, input [8*160-1:0] reason);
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

  task automatic fail(input [8*160-1:0] reason);
    test_end(1'b0, reason);
  endtask

  task automatic note(input [8*160-1:0] text);
    $display("[%0d] %0s: %0s", cycle, test_name, text);
  endtask

  task automatic tb_error(input [8*160-1:0] text);
    begin
      if (tb_errors == 0) tb_error_text = text;
      tb_errors = tb_errors + 1;
      $display("[%0d] tb ERROR: %0s", cycle, text);
    end
  endtask

  function automatic [63:0] next_random;
    begin
      random_state = mix64(random_state);
      next_random = random_state;
    end
  endfunction

  // Expected outcome of the running test
  reg [3:0] want_result;
  reg want_pending;
  reg want_entered;
  reg want_complete;
  reg keep_fault;
  reg fault_held;

  `include "tb_bist_apb.svh"
  `include "tb_bist_monitor.svh"
  `include "tb_bist_helpers.svh"
  `include "tb_bist_tests_run.svh"
  `include "tb_bist_tests_ctrl.svh"
  `include "tb_bist_tests_regs.svh"
  `include "tb_bist_tests_meet.svh"

  // Collect model errors
  always @(posedge clk) begin : collect_errors
    if (!finished) begin
      if (core_slot[0].core.error_count != 0) fail(core_slot[0].core.error_text);
      if (core_slot[1].core.error_count != 0) fail(core_slot[1].core.error_text);
      if (core_slot[2].core.error_count != 0) fail(core_slot[2].core.error_text);
      if (core_slot[3].core.error_count != 0) fail(core_slot[3].core.error_text);
      if (offline.error_count != 0) fail(offline.error_text);
      if (mem.error_count != 0) fail(mem.error_text);
      if (tb_errors > 20) fail(tb_error_text);
    end
  end

  // Outputs in reset and in the first cycles after it
  reg reset_edge_seen;
  initial reset_edge_seen = 1'b0;

  always @(posedge clk) begin : reset_monitor
    if (!rst_n) begin
      if (reset_edge_seen &&
          (offline_req !== 4'd0 || m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0 ||
           s_apb_pready !== 1'b0 || irq_o !== 1'b0 || fault_o !== `CPO_BIST_FAULT_OK)) begin
        $display("[%0d] in reset: offline_req %b ARVALID %b RREADY %b PREADY %b irq_o %b fault_o %b",
                 cycle, offline_req, m_axi_arvalid, m_axi_rready, s_apb_pready, irq_o, fault_o);
        tb_error("an output differs from its reset value in reset");
      end
      reset_edge_seen = 1'b1;
    end else begin
      if (reset_edge_seen && cycle == 64'd0 && (m_axi_rready !== 1'b0 || s_apb_pready !== 1'b0))
        tb_error("RREADY or PREADY high in cycle 0");
      if (cycle >= 64'd1 && s_apb_pready !== 1'b1) tb_error("PREADY low after cycle 0");
      if (cycle >= 64'd1) reset_edge_seen = 1'b0;
      if (fault_o !== `CPO_BIST_FAULT_OK && fault_o !== `CPO_BIST_FAULT_RAISED)
        tb_error("fault_o is not a dual-rail code");
      if (^{offline_req, m_axi_arvalid, irq_o, core_test_mode, core_scan_en, core_clk_en,
            core_reset} === 1'bx)
        tb_error("an unknown value on a control output");
    end
  end

  // Watchdog
  always @(posedge clk) begin : watchdog
    if (cycle > WATCHDOG_TOTAL) fail("watchdog, the test ran past 3000000 cycles");
  end

  // Start every test group at once. Each group runs the named test or returns at once, and
  // each runs in a process of its own so that the simulator compiles them separately.
  localparam TEST_GROUPS = 4;
  reg tests_start;
  integer groups_done;
  integer tests_found;

  `define TB_BIST_GROUP(name) \
  initial begin : name``_tests \
    reg found; \
    wait (tests_start === 1'b1); \
    run_``name``_test(found); \
    if (found) tests_found = tests_found + 1; \
    groups_done = groups_done + 1; \
  end

  `TB_BIST_GROUP(run)
  `TB_BIST_GROUP(ctrl)
  `TB_BIST_GROUP(regs)
  `TB_BIST_GROUP(meet)

  initial begin : main
    finished = 1'b0;
    tb_errors = 0;
    tb_error_text = "";
    test_count = 32'd0;
    tests_start = 1'b0;
    groups_done = 0;
    tests_found = 0;
    ref_request = 1'b0;
    keep_fault = 1'b0;
    fault_held = 1'b0;
    rst_n = 1'b0;
    apb_idle;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'd1;
    $display("TEST %0s seed %0d", test_name, seed);
    random_state = mix64(seed ^ 64'h0B15_7B15);
    mem.random_state = mix64(seed ^ 64'h3E3);
    mem.data_seed = mix64(seed ^ 64'hDA7A);
    defaults;
    tests_start = 1'b1;
    wait (groups_done == TEST_GROUPS);
    if (tests_found == 0) fail("unknown test name");
    test_end(1'b1, "");
  end

endmodule
