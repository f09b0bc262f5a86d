// Testbench hash and random functions

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

function automatic [63:0] mix64(input [63:0] value);
  reg [63:0] z;
  begin
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    mix64 = z ^ (z >> 31);
  end
endfunction

function automatic [63:0] xorshift64(input [63:0] value);
  reg [63:0] z;
  begin
    z = (value == 64'd0) ? 64'h2545_F491_4F6C_DD1D : value;
    z = z ^ (z << 13);
    z = z ^ (z >> 7);
    z = z ^ (z << 17);
    xorshift64 = z;
  end
endfunction

// Byte lanes of a narrow beat
function automatic [15:0] lane_mask(input [39:0] addr, input [2:0] size);
  reg [15:0] ones;
  begin
    ones = (16'd1 << (5'd1 << size)) - 16'd1;
    if (size == 3'd4) ones = 16'hFFFF;
    lane_mask = ones << (addr[3:0] & ~((4'd1 << size) - 4'd1));
  end
endfunction

function automatic [127:0] strb_bits(input [15:0] strb);
  integer byte_index;
  begin
    strb_bits = 128'd0;
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
      if (strb[byte_index]) strb_bits[byte_index*8+:8] = 8'hFF;
  end
endfunction
