// APB driver

reg [31:0] apb_rdata;
reg apb_err;
reg [63:0] apb_cycle;
reg apb_irq;
reg [63:0] apb_when;

task automatic apb_idle;
  begin
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 12'd0;
    s_apb_pwdata = 32'd0;
    s_apb_pstrb = 4'hF;
    s_apb_pprot = 3'b000;
    apb_when = 64'd0;
  end
endtask

// One transfer. With apb_when set, its access phase falls in that cycle. Every transfer runs
// in the driver process, because a task body inlined at each call site made the compiled
// testbench too large.
reg apb_cmd_valid;
reg apb_cmd_write;
reg [11:0] apb_cmd_address;
reg [31:0] apb_cmd_data;
reg [3:0] apb_cmd_strobes;
reg [1:0] apb_cmd_check;
reg [31:0] apb_cmd_expect;
reg [31:0] apb_cmd_mask;

localparam APB_ANY = 2'd0;
localparam APB_OKAY = 2'd1;
localparam APB_REFUSED = 2'd2;

initial apb_cmd_valid = 1'b0;

task automatic apb_command(input write, input [11:0] address, input [31:0] data,
                           input [3:0] strobes, input [1:0] check, input [31:0] wanted,
                           input [31:0] mask);
  begin
    while (apb_cmd_valid === 1'b1) @(apb_cmd_valid);
    apb_cmd_write = write;
    apb_cmd_address = address;
    apb_cmd_data = data;
    apb_cmd_strobes = strobes;
    apb_cmd_check = check;
    apb_cmd_expect = wanted;
    apb_cmd_mask = mask;
    apb_cmd_valid = 1'b1;
    wait (apb_cmd_valid === 1'b0);
  end
endtask

task automatic apb_access(input write, input [11:0] address, input [31:0] data,
                          input [3:0] strobes);
  apb_command(write, address, data, strobes, APB_ANY, 32'd0, 32'd0);
endtask

always begin : apb_driver
  integer waits;
  wait (apb_cmd_valid === 1'b1);
  @(negedge clk);
  while (apb_when != 64'd0 && cycle + 64'd1 < apb_when) @(negedge clk);
  apb_when = 64'd0;
  s_apb_psel = 1'b1;
  s_apb_penable = 1'b0;
  s_apb_pwrite = apb_cmd_write;
  s_apb_paddr = apb_cmd_address;
  s_apb_pwdata = apb_cmd_write ? apb_cmd_data : 32'hDEAD_BEEF;
  s_apb_pstrb = apb_cmd_write ? apb_cmd_strobes : 4'h0;
  @(negedge clk);
  s_apb_penable = 1'b1;
  @(posedge clk);
  waits = 0;
  while (s_apb_pready !== 1'b1) begin
    waits = waits + 1;
    if (waits == 1) tb_error("PREADY low in an access phase");
    if (waits > 16) fail("APB transfer never completed");
    @(posedge clk);
  end
  apb_rdata = s_apb_prdata;
  apb_err = s_apb_pslverr;
  apb_cycle = cycle;
  apb_irq = irq_o;

  // Check that irq_o and fault_o follow their status bits in the same cycle
  if (!apb_cmd_write && apb_cmd_address == `CPO_BIST_REG_IRQ_STATUS && s_apb_prdata[0] !== irq_o)
    tb_error("irq_o differs from IRQ_STATUS[0]");
  if (!apb_cmd_write && apb_cmd_address == `CPO_BIST_REG_FAULT_STATUS &&
      fault_o !== (s_apb_prdata[0] ? `CPO_BIST_FAULT_RAISED : `CPO_BIST_FAULT_OK))
    tb_error("fault_o differs from FAULT_STATUS[0]");
  if (^{s_apb_prdata, s_apb_pslverr} === 1'bx) tb_error("unknown PRDATA or PSLVERR");
  // Check the answer
  if (apb_cmd_check == APB_OKAY && apb_err !== 1'b0) begin
    $display("[%0d] %0s of %h at %h answered with PSLVERR", cycle,
             apb_cmd_write ? "write" : "read", apb_cmd_data, apb_cmd_address);
    tb_error("PSLVERR on a legal access");
  end
  if (apb_cmd_check == APB_REFUSED && apb_err !== 1'b1) begin
    $display("[%0d] write of %h strobes %b to %h not refused", cycle, apb_cmd_data,
             apb_cmd_strobes, apb_cmd_address);
    tb_error("a write that must be refused got no PSLVERR");
  end
  if ((apb_rdata & apb_cmd_mask) !== (apb_cmd_expect & apb_cmd_mask)) begin
    $display("[%0d] %h reads %h, expected %h under mask %h", cycle, apb_cmd_address, apb_rdata,
             apb_cmd_expect, apb_cmd_mask);
    tb_error("a register reads other than expected");
  end

  @(negedge clk);
  s_apb_psel = 1'b0;
  s_apb_penable = 1'b0;
  apb_cmd_valid = 1'b0;
end

task automatic apb_write(input [11:0] address, input [31:0] data);
  apb_command(1'b1, address, data, 4'hF, APB_OKAY, 32'd0, 32'd0);
endtask

task automatic apb_write_refused(input [11:0] address, input [31:0] data, input [3:0] strobes);
  apb_command(1'b1, address, data, strobes, APB_REFUSED, 32'd0, 32'd0);
endtask

task automatic apb_read(input [11:0] address, output [31:0] data);
  begin
    apb_command(1'b0, address, 32'd0, 4'h0, APB_OKAY, 32'd0, 32'd0);
    data = apb_rdata;
  end
endtask

task automatic apb_expect(input [11:0] address, input [31:0] value, input [31:0] mask);
  apb_command(1'b0, address, 32'd0, 4'h0, APB_OKAY, value, mask);
endtask
