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

initial apb_cmd_valid = 1'b0;

task automatic apb_access(input write, input [11:0] address, input [31:0] data,
                          input [3:0] strobes);
  begin
    while (apb_cmd_valid === 1'b1) @(apb_cmd_valid);
    apb_cmd_write = write;
    apb_cmd_address = address;
    apb_cmd_data = data;
    apb_cmd_strobes = strobes;
    apb_cmd_valid = 1'b1;
    wait (apb_cmd_valid === 1'b0);
  end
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
  @(negedge clk);
  s_apb_psel = 1'b0;
  s_apb_penable = 1'b0;
  apb_cmd_valid = 1'b0;
end

task automatic apb_write(input [11:0] address, input [31:0] data);
  begin
    apb_access(1'b1, address, data, 4'hF);
    if (apb_err !== 1'b0) begin
      $display("[%0d] write of %h to %h answered with PSLVERR", cycle, data, address);
      tb_error("PSLVERR on a legal write");
    end
  end
endtask

task automatic apb_write_refused(input [11:0] address, input [31:0] data, input [3:0] strobes);
  begin
    apb_access(1'b1, address, data, strobes);
    if (apb_err !== 1'b1) begin
      $display("[%0d] write of %h strobes %b to %h not refused", cycle, data, strobes, address);
      tb_error("a write that must be refused got no PSLVERR");
    end
  end
endtask

task automatic apb_read(input [11:0] address, output [31:0] data);
  begin
    apb_access(1'b0, address, 32'd0, 4'h0);
    if (apb_err !== 1'b0) begin
      $display("[%0d] read of %h answered with PSLVERR", cycle, address);
      tb_error("PSLVERR on a legal read");
    end
    data = apb_rdata;
  end
endtask

task automatic apb_expect(input [11:0] address, input [31:0] value, input [31:0] mask);
  reg [31:0] data;
  begin
    apb_read(address, data);
    if ((data & mask) !== (value & mask)) begin
      $display("[%0d] %h reads %h, expected %h under mask %h", cycle, address, data, value, mask);
      tb_error("a register reads other than expected");
    end
  end
endtask
