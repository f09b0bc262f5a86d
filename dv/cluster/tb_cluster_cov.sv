// Event counts of the cluster testbench

module tb_cluster_cov (
    input wire clk,
    input wire rst_n,
    input wire [3:0] offline_req,
    input wire [3:0] offline_ack,
    input wire [3:0] offline_deny,
    input wire [3:0] core_test_mode,
    input wire [3:0] core_reset,
    input wire bist_irq,
    input wire [1:0] bist_fault,
    input wire [1:0] dcls_fault
);

  integer requests[0:3];
  integer acks[0:3];
  integer denials[0:3];
  integer tests_entered[0:3];
  integer core_resets[0:3];
  integer tests_ended;
  integer bist_faults;
  integer dcls_faults;
  integer resets;
  reg [3:0] last_req;
  reg [3:0] last_ack;
  reg [3:0] last_deny;
  reg [3:0] last_test_mode;
  reg [3:0] last_core_reset;
  reg last_irq;
  reg [1:0] last_bist_fault;
  reg [1:0] last_dcls_fault;
  reg last_rst_n;

  initial begin : clear
    integer core;
    for (core = 0; core < 4; core = core + 1) begin
      requests[core] = 0;
      acks[core] = 0;
      denials[core] = 0;
      tests_entered[core] = 0;
      core_resets[core] = 0;
    end
    tests_ended = 0;
    bist_faults = 0;
    dcls_faults = 0;
    resets = 0;
    last_req = 4'd0;
    last_ack = 4'd0;
    last_deny = 4'd0;
    last_test_mode = 4'd0;
    last_core_reset = 4'd0;
    last_irq = 1'b0;
    last_bist_fault = 2'b01;
    last_dcls_fault = 2'b01;
    last_rst_n = 1'b1;
  end

  // Count rising edges
  always @(posedge clk) begin : count
    integer core;
    if (!rst_n && last_rst_n) resets = resets + 1;
    last_rst_n = rst_n;
    if (rst_n) begin
      for (core = 0; core < 4; core = core + 1) begin
        if (offline_req[core] && !last_req[core]) requests[core] = requests[core] + 1;
        if (offline_ack[core] && !last_ack[core]) acks[core] = acks[core] + 1;
        if (offline_deny[core] && !last_deny[core]) denials[core] = denials[core] + 1;
        if (core_reset[core] && !last_core_reset[core]) core_resets[core] = core_resets[core] + 1;
        if (core_test_mode[core] && !last_test_mode[core])
          tests_entered[core] = tests_entered[core] + 1;
      end
      if (bist_irq && !last_irq) tests_ended = tests_ended + 1;
      if (bist_fault == 2'b10 && last_bist_fault == 2'b01) bist_faults = bist_faults + 1;
      if (dcls_fault == 2'b10 && last_dcls_fault == 2'b01) dcls_faults = dcls_faults + 1;
      last_req = offline_req;
      last_ack = offline_ack;
      last_deny = offline_deny;
      last_test_mode = core_test_mode;
      last_core_reset = core_reset;
      last_irq = bist_irq;
      last_bist_fault = bist_fault;
      last_dcls_fault = dcls_fault;
    end
  end

  task automatic report;
    integer core;
    begin
      for (core = 0; core < 4; core = core + 1)
        $display("cover: core %0d offline requests %0d, acks %0d, denials %0d, tests entered %0d, core resets %0d",
                 core, requests[core], acks[core], denials[core], tests_entered[core],
                 core_resets[core]);
      $display("cover: tests ended %0d, BIST faults %0d, Chirripo-DCLS faults %0d, cluster resets %0d",
               tests_ended, bist_faults, dcls_faults, resets);
    end
  endtask

endmodule
