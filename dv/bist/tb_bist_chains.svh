// Scan chains of one core model

// Flop i of every chain sits in word (head + i) mod depth, so a shift moves one word
reg [63:0] flops[0:`TB_DEPTH-1];
reg [63:0] snapshot[0:`TB_DEPTH-1];
reg [63:0] valid[0:`TB_DEPTH-1];
reg [64*`TB_LEN_W-1:0] valid_lengths;
reg [`TB_DEPTH_W-1:0] head;
integer longest;
reg uniform;
reg last_capture;
reg slow_rose;

function automatic integer length_of(input [64*`TB_LEN_W-1:0] lengths, input integer chain);
  length_of = lengths[chain*`TB_LEN_W+:`TB_LEN_W];
endfunction

function automatic [2:0] kind_of(input [5:0] kinds, input integer slot);
  kind_of = kinds[slot*3+:3];
endfunction

function automatic [5:0] chain_of(input [11:0] chains, input integer slot);
  chain_of = chains[slot*6+:6];
endfunction

function automatic integer flop_of(input [2*`TB_DEPTH_W-1:0] positions, input integer slot);
  flop_of = positions[slot*`TB_DEPTH_W+:`TB_DEPTH_W];
endfunction

// Give every word a known value, so that a chain made longer later never shifts out X
task automatic chains_fill(input [63:0] salt);
  integer index;
  for (index = 0; index < `TB_DEPTH; index = index + 1) flops[index] = mix64(salt ^ ~index);
endtask

// Rebuild the table of existing flops after a length change
task automatic chains_lengths(input [64*`TB_LEN_W-1:0] lengths);
  integer chain;
  integer index;
  begin
    if (lengths !== valid_lengths) begin
      valid_lengths = lengths;
      longest = 1;
      uniform = 1'b1;
      for (chain = 0; chain < 64; chain = chain + 1) begin
        if (length_of(lengths, chain) > longest) longest = length_of(lengths, chain);
        if (length_of(lengths, chain) != length_of(lengths, 0)) uniform = 1'b0;
      end
      for (index = 0; index < `TB_DEPTH; index = index + 1) valid[index] = 64'd0;
      for (chain = 0; chain < 64; chain = chain + 1)
        for (index = 0; index < length_of(lengths, chain); index = index + 1)
          valid[index][chain] = 1'b1;
    end
  end
endtask

// Reset state, a hash of the core and flop position
task automatic chains_reset(input [63:0] salt);
  integer index;
  begin
    for (index = 0; index < longest; index = index + 1)
      flops[(head + index) % `TB_DEPTH] = mix64(salt ^ index);
    slow_rose = 1'b0;
    last_capture = 1'b0;
  end
endtask

task automatic chains_shift(input [63:0] scan_in, input [5:0] kinds, input [11:0] chains,
                            input [2*`TB_DEPTH_W-1:0] positions, input [1:0] values);
  integer slot;
  begin
    head = head - 1'b1;
    flops[head] = scan_in;
    for (slot = 0; slot < 2; slot = slot + 1)
      if (kind_of(kinds, slot) == `TB_FAULT_BROKEN)
        flops[(head + flop_of(positions, slot)) % `TB_DEPTH][chain_of(chains, slot)] = values[slot];
    last_capture = 1'b0;
  end
endtask

// One capture pulse. A slow-to-rise flop that rose at the pulse of the previous cycle still
// reads 0 to its fanout at this one.
task automatic chains_capture(input [5:0] kinds, input [11:0] chains,
                              input [2*`TB_DEPTH_W-1:0] positions, input [1:0] values);
  integer index;
  integer slot;
  reg [63:0] next;
  reg [63:0] previous;
  reg rose;
  begin
    for (index = 0; index < longest; index = index + 1)
      snapshot[index] = flops[(head + index) % `TB_DEPTH] & valid[index];
    for (slot = 0; slot < 2; slot = slot + 1)
      if (kind_of(kinds, slot) == `TB_FAULT_SLOW_RISE && last_capture && slow_rose)
        snapshot[flop_of(positions, slot)][chain_of(chains, slot)] = 1'b0;

    rose = 1'b0;
    for (index = 0; index < longest; index = index + 1) begin
      previous = flops[(head + index) % `TB_DEPTH];
      next = capture_word(index > 0 ? snapshot[index-1] : 64'd0, snapshot[index],
                          index + 1 < longest ? snapshot[index+1] : 64'd0, index);
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (kind_of(kinds, slot) == `TB_FAULT_STUCK_AT && flop_of(positions, slot) == index)
          next[chain_of(chains, slot)] = values[slot];
        if (kind_of(kinds, slot) == `TB_FAULT_SLOW_RISE && flop_of(positions, slot) == index)
          rose = !previous[chain_of(chains, slot)] && next[chain_of(chains, slot)];
      end
      flops[(head + index) % `TB_DEPTH] = next & valid[index];
    end
    slow_rose = rose;
    last_capture = 1'b1;
  end
endtask

// Last flop of every chain
function automatic [63:0] chains_out(input [64*`TB_LEN_W-1:0] lengths, input [5:0] kinds,
                                     input [11:0] chains, input [1:0] values);
  integer chain;
  integer slot;
  begin
    if (uniform && lengths === valid_lengths)
      chains_out = flops[(head + longest - 1) % `TB_DEPTH];
    else
      for (chain = 0; chain < 64; chain = chain + 1)
        chains_out[chain] = flops[(head + length_of(lengths, chain) - 1) % `TB_DEPTH][chain];
    for (slot = 0; slot < 2; slot = slot + 1)
      if (kind_of(kinds, slot) == `TB_FAULT_STUCK_CHAIN)
        chains_out[chain_of(chains, slot)] = values[slot];
      else if (kind_of(kinds, slot) == `TB_FAULT_STUCK_ALL)
        chains_out = {64{values[slot]}};
  end
endfunction
