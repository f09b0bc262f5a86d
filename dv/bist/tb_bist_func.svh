// Logic BIST testbench functions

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

function automatic [63:0] rotl64(input [63:0] value, input integer amount);
  rotl64 = (value << amount) | (value >> (64 - amount));
endfunction

// Ring generator and MISR feedback, x^64 + x^63 + x^61 + x^60 + 1
function automatic [63:0] ring_step(input [63:0] state, input [7:0] channels, input inject);
  reg [63:0] next;
  integer j;
  begin
    next = {state[62:0], state[63] ^ state[62] ^ state[60] ^ state[59]};
    if (inject)
      for (j = 0; j < 8; j = j + 1) next[8*j] = next[8*j] ^ channels[j];
    ring_step = next;
  end
endfunction

function automatic [63:0] misr_step(input [63:0] state, input [63:0] data);
  misr_step = {state[62:0], state[63] ^ state[62] ^ state[60] ^ state[59]} ^ data;
endfunction

// Phase shifter taps, typed in from the specification's table
function automatic [17:0] phase_taps(input [5:0] chain);
  reg [17:0] taps;
  begin
    case (chain)
      6'd0: taps = {6'd62, 6'd6, 6'd1};
      6'd1: taps = {6'd59, 6'd43, 6'd11};
      6'd2: taps = {6'd59, 6'd34, 6'd20};
      6'd3: taps = {6'd61, 6'd54, 6'd31};
      6'd4: taps = {6'd60, 6'd33, 6'd28};
      6'd5: taps = {6'd63, 6'd7, 6'd1};
      6'd6: taps = {6'd49, 6'd30, 6'd22};
      6'd7: taps = {6'd50, 6'd15, 6'd7};
      6'd8: taps = {6'd39, 6'd38, 6'd7};
      6'd9: taps = {6'd42, 6'd25, 6'd8};
      6'd10: taps = {6'd60, 6'd42, 6'd25};
      6'd11: taps = {6'd59, 6'd22, 6'd19};
      6'd12: taps = {6'd33, 6'd18, 6'd5};
      6'd13: taps = {6'd60, 6'd24, 6'd20};
      6'd14: taps = {6'd55, 6'd47, 6'd21};
      6'd15: taps = {6'd46, 6'd37, 6'd27};
      6'd16: taps = {6'd57, 6'd26, 6'd2};
      6'd17: taps = {6'd35, 6'd24, 6'd12};
      6'd18: taps = {6'd54, 6'd26, 6'd14};
      6'd19: taps = {6'd31, 6'd25, 6'd15};
      6'd20: taps = {6'd63, 6'd54, 6'd31};
      6'd21: taps = {6'd56, 6'd46, 6'd3};
      6'd22: taps = {6'd62, 6'd58, 6'd13};
      6'd23: taps = {6'd38, 6'd36, 6'd26};
      6'd24: taps = {6'd28, 6'd14, 6'd6};
      6'd25: taps = {6'd45, 6'd41, 6'd14};
      6'd26: taps = {6'd63, 6'd33, 6'd22};
      6'd27: taps = {6'd59, 6'd48, 6'd32};
      6'd28: taps = {6'd49, 6'd24, 6'd15};
      6'd29: taps = {6'd16, 6'd9, 6'd5};
      6'd30: taps = {6'd28, 6'd19, 6'd13};
      6'd31: taps = {6'd59, 6'd42, 6'd8};
      6'd32: taps = {6'd25, 6'd19, 6'd18};
      6'd33: taps = {6'd29, 6'd18, 6'd6};
      6'd34: taps = {6'd53, 6'd42, 6'd31};
      6'd35: taps = {6'd19, 6'd6, 6'd2};
      6'd36: taps = {6'd50, 6'd24, 6'd9};
      6'd37: taps = {6'd44, 6'd30, 6'd1};
      6'd38: taps = {6'd50, 6'd49, 6'd8};
      6'd39: taps = {6'd28, 6'd18, 6'd6};
      6'd40: taps = {6'd54, 6'd49, 6'd21};
      6'd41: taps = {6'd54, 6'd23, 6'd15};
      6'd42: taps = {6'd57, 6'd29, 6'd22};
      6'd43: taps = {6'd58, 6'd52, 6'd8};
      6'd44: taps = {6'd60, 6'd53, 6'd24};
      6'd45: taps = {6'd28, 6'd23, 6'd1};
      6'd46: taps = {6'd59, 6'd49, 6'd45};
      6'd47: taps = {6'd48, 6'd15, 6'd14};
      6'd48: taps = {6'd25, 6'd7, 6'd1};
      6'd49: taps = {6'd51, 6'd47, 6'd27};
      6'd50: taps = {6'd61, 6'd17, 6'd0};
      6'd51: taps = {6'd37, 6'd29, 6'd13};
      6'd52: taps = {6'd51, 6'd43, 6'd13};
      6'd53: taps = {6'd62, 6'd30, 6'd13};
      6'd54: taps = {6'd62, 6'd38, 6'd15};
      6'd55: taps = {6'd52, 6'd40, 6'd38};
      6'd56: taps = {6'd58, 6'd49, 6'd3};
      6'd57: taps = {6'd40, 6'd19, 6'd17};
      6'd58: taps = {6'd36, 6'd27, 6'd7};
      6'd59: taps = {6'd33, 6'd32, 6'd10};
      6'd60: taps = {6'd63, 6'd51, 6'd9};
      6'd61: taps = {6'd39, 6'd34, 6'd0};
      6'd62: taps = {6'd37, 6'd35, 6'd32};
      6'd63: taps = {6'd49, 6'd33, 6'd7};
      default: taps = 18'd0;
    endcase
    phase_taps = taps;
  end
endfunction

function automatic [63:0] phase_shift(input [63:0] state);
  reg [17:0] taps;
  integer chain;
  begin
    for (chain = 0; chain < 64; chain = chain + 1) begin
      taps = phase_taps(chain);
      phase_shift[chain] = state[taps[17:12]] ^ state[taps[11:6]] ^ state[taps[5:0]];
    end
  end
endfunction

// Core capture logic. Word i holds flop i of every chain, and each flop's next value mixes
// flops i-1, i and i+1 of several chains through AND, OR and XOR, plus a constant that keeps
// an all-zero core from staying at zero. The XOR term carries every flop to flop i of the
// chain 13 places up, so one changed flop always changes the next state.
function automatic [63:0] capture_word(input [63:0] previous, input [63:0] current,
                                       input [63:0] following, input integer index);
  capture_word = (rotl64(current, 1) & rotl64(following, 7)) ^
                 (rotl64(previous, 3) | rotl64(current, 29)) ^
                 rotl64(current, 13) ^
                 (~rotl64(following, 40) & rotl64(previous, 51)) ^
                 rotl64(64'hC3A5_F00F_5A3C_0FF0, index % 64);
endfunction

// Pattern memory contents, a hash of the byte address of each 16-byte beat
function automatic [127:0] beat_data(input [63:0] data_seed, input [39:0] address);
  beat_data = {mix64(data_seed ^ {address, 1'b1}), mix64(data_seed ^ {address, 1'b0})};
endfunction
