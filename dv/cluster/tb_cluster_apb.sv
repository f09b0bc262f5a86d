// APB requester of the cluster testbench

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_cluster_apb #(
    parameter [8*8-1:0] NAME = "apb"
) (
    input wire clk,
    input wire [63:0] cycle,

    // Command from the tests, answered by a pulse on done
    input wire cmd_valid,
    input wire cmd_write,
    input wire [11:0] cmd_addr,
    input wire [31:0] cmd_wdata,
    input wire [3:0] cmd_strb,
    input wire [1:0] cmd_check,
    input wire cmd_compare,
    input wire [31:0] cmd_expect,
    input wire [31:0] cmd_mask,
    output reg done,
    output reg [31:0] rsp_rdata,
    output reg rsp_err,
    output reg [63:0] rsp_cycle,

    // APB4 requester
    output reg psel,
    output reg penable,
    output reg pwrite,
    output reg [11:0] paddr,
    output reg [31:0] pwdata,
    output reg [3:0] pstrb,
    output reg [2:0] pprot,
    input wire pready,
    input wire [31:0] prdata,
    input wire pslverr
);

  localparam IDLE = 2'd0;
  localparam SETUP = 2'd1;
  localparam ACCESS = 2'd2;

  reg [1:0] phase;
  integer error_count;
  reg [8*128-1:0] error_text;

  initial begin
    phase = IDLE;
    done = 1'b0;
    rsp_rdata = 32'd0;
    rsp_err = 1'b0;
    rsp_cycle = 64'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'd0;
    pwdata = 32'd0;
    pstrb = 4'h0;
    pprot = 3'b000;
    error_count = 0;
    error_text = "";
  end

  task automatic report(input [8*128-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] %0s ERROR: %0s", cycle, NAME, text);
    end
  endtask

  // One transfer per command, with one idle cycle between transfers
  always @(posedge clk) begin : bus
    done <= 1'b0;
    case (phase)
      IDLE:
      if (cmd_valid === 1'b1 && !done) begin
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= cmd_write;
        paddr <= cmd_addr;
        pwdata <= cmd_write ? cmd_wdata : 32'hDEAD_BEEF;
        pstrb <= cmd_write ? cmd_strb : 4'h0;
        phase = SETUP;
      end
      SETUP: begin
        penable <= 1'b1;
        phase = ACCESS;
      end
      default: begin
        if (pready !== 1'b1) report("PREADY low in an access phase");
        rsp_rdata = prdata;
        rsp_err = pslverr;
        rsp_cycle = cycle;
        if (^{prdata, pslverr} === 1'bx) report("unknown PRDATA or PSLVERR");
        if (cmd_check == `TB_APB_OKAY && pslverr !== 1'b0) begin
          $display("[%0d] %0s: %0s of 0x%08h at 0x%03h answered with PSLVERR", cycle, NAME,
                   cmd_write ? "write" : "read", cmd_wdata, cmd_addr);
          report("PSLVERR on a legal access");
        end
        if (cmd_check == `TB_APB_REFUSED && pslverr !== 1'b1) begin
          $display("[%0d] %0s: write of 0x%08h to 0x%03h was not refused", cycle, NAME, cmd_wdata,
                   cmd_addr);
          report("an access that must be refused got no PSLVERR");
        end
        if (cmd_compare && (prdata & cmd_mask) !== (cmd_expect & cmd_mask)) begin
          $display("[%0d] %0s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", cycle,
                   NAME, cmd_addr, prdata, cmd_expect, cmd_mask);
          report("a register reads a value other than expected");
        end
        psel <= 1'b0;
        penable <= 1'b0;
        done <= 1'b1;
        phase = IDLE;
      end
    endcase
  end

endmodule
