// Deterministic core model

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_core (
    input wire clk,
    input wire rst_n,
    input wire [63:0] cycle,
    input wire [1:0] core_index,
    input wire [2:0] st_latency,

    // AXI4 master
    output reg [`CPO_ID_W-1:0] m_axi_awid,
    output reg [`CPO_ADDR_W-1:0] m_axi_awaddr,
    output reg [`CPO_LEN_W-1:0] m_axi_awlen,
    output reg [`CPO_SIZE_W-1:0] m_axi_awsize,
    output reg [`CPO_BURST_W-1:0] m_axi_awburst,
    output reg m_axi_awlock,
    output reg [`CPO_CACHE_W-1:0] m_axi_awcache,
    output reg [`CPO_PROT_W-1:0] m_axi_awprot,
    output reg m_axi_awvalid,
    input wire m_axi_awready,
    output reg [`CPO_DATA_W-1:0] m_axi_wdata,
    output reg [`CPO_STRB_W-1:0] m_axi_wstrb,
    output reg m_axi_wlast,
    output reg m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`CPO_ID_W-1:0] m_axi_bid,
    input wire [`CPO_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output reg [`CPO_ID_W-1:0] m_axi_arid,
    output reg [`CPO_ADDR_W-1:0] m_axi_araddr,
    output reg [`CPO_LEN_W-1:0] m_axi_arlen,
    output reg [`CPO_SIZE_W-1:0] m_axi_arsize,
    output reg [`CPO_BURST_W-1:0] m_axi_arburst,
    output reg m_axi_arlock,
    output reg [`CPO_CACHE_W-1:0] m_axi_arcache,
    output reg [`CPO_PROT_W-1:0] m_axi_arprot,
    output reg m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`CPO_ID_W-1:0] m_axi_rid,
    input wire [`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [`CPO_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // Retire port
    output reg [`CPO_RET_SLOTS-1:0] ret_valid,
    output reg [`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] ret_pc,
    output reg [`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] ret_insn,
    output reg [`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] ret_rd,
    output reg [`CPO_RET_SLOTS-1:0] ret_wen,
    output reg [`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] ret_wdata,

    // Drain and flush
    input wire drain_req,
    output reg drain_ack,
    input wire flush_req,
    output reg flush_ack,

    // State port
    input wire st_valid,
    output wire st_ready,
    input wire st_write,
    input wire [`CPO_ST_ADDR_W-1:0] st_addr,
    input wire [`CPO_ST_DATA_W-1:0] st_wdata,
    output reg st_rvalid,
    output reg [`CPO_ST_DATA_W-1:0] st_rdata,

    input wire [`CPO_IRQ_W-1:0] irq
);

  `include "tb_func.svh"

  // Keep one compiled copy of the model for all its instances
  /* verilator no_inline_module */

  // Structure depths of the reference core. The timers are scaled down so that
  // tests stay short. A drain walks the 512-entry ROB at 64 entries a cycle
  // (8 cycles). A flush spends 16 cycles letting the four page walkers go idle
  // and 48 cycles invalidating the 12K-entry L2 BTB and the micro-op cache at
  // 256 entries a cycle, after the L1D has been cleaned.
  localparam ROB_DEPTH = 512;
  localparam SB_DEPTH = 64;
  localparam MAX_READS = 64;
  localparam MAX_WRITES = 64;
  localparam FILL_BUFFERS = 16;
  localparam DIRTY_LINES = 4;
  localparam WQ_DEPTH = 8;
  localparam WIDTH = `CPO_RET_SLOTS;
  localparam DRAIN_CYCLES = 8;
  localparam FLUSH_CYCLES = 64;
  localparam IMAGE = 512;
  localparam SCRIPT_DEPTH = 1024;

  // Architectural state
  reg [63:0] image[0:IMAGE-1];
  reg [63:0] boot_image[0:IMAGE-1];
  reg [63:0] control_word;

  // Program and run knobs, equal on both cores of a pair
  reg [9:0] mix_load;
  reg [9:0] mix_load_line;
  reg [9:0] mix_store;
  reg [9:0] mix_store_line;
  reg [9:0] mix_dev_load;
  reg [9:0] mix_dev_store;
  reg [9:0] mix_branch;
  reg [9:0] mix_csr;
  reg [9:0] used_words;
  reg [63:0] halt_at;
  reg hang_drain;
  reg hang_flush;
  reg hang_state;
  reg st_stall;
  reg early_offer;
  reg [3:0] dev_slots;

  // Reset and scan of this core alone, as a logic BIST controller runs them while it is offline
  reg core_reset;
  reg scramble;
  reg [63:0] scramble_state;

  // One exclusive read and write, started by a test while the core is quiet
  integer excl_step;
  reg excl_done;
  reg [39:0] excl_addr;
  reg [1:0] excl_rresp;
  reg [1:0] excl_bresp;
  reg ar_lock;
  reg wq_lock[0:WQ_DEPTH-1];

  // Reads the program never made, issued at a chosen cycle and watched by a test
  localparam PROBES = 2;
  reg probe_armed[0:PROBES-1];
  reg probe_pending[0:PROBES-1];
  reg [63:0] probe_at[0:PROBES-1];
  reg [5:0] probe_id[0:PROBES-1];
  reg [39:0] probe_addr[0:PROBES-1];
  reg [7:0] probe_len[0:PROBES-1];
  reg [2:0] probe_size[0:PROBES-1];
  reg probe_lock[0:PROBES-1];
  integer probe_slot[0:PROBES-1];
  reg [63:0] probe_taken[0:PROBES-1];
  reg [63:0] probe_done_at[0:PROBES-1];
  integer probe_beats[0:PROBES-1];
  integer probe_slverr[0:PROBES-1];
  integer probe_other_resp[0:PROBES-1];
  integer probe_last_bad[0:PROBES-1];
  reg [127:0] probe_data[0:PROBES*4-1];

  // Response readies pulled low by a test, outside the program
  reg bready_reg;
  reg rready_reg;
  reg bready_drop;
  reg rready_drop;
  assign m_axi_bready = bready_reg && !bready_drop;
  assign m_axi_rready = rready_reg && !rready_drop;

  // Divergence injection
  reg [4:0] inj_kind;
  reg [63:0] inj_at;
  reg [9:0] inj_word;
  reg [5:0] inj_bit;
  reg inj_sticky;
  reg inj_armed;
  reg [63:0] inj_cycle;
  integer inj_count;
  reg disturbed;
  reg [1:0] inj_select;
  reg flush_pulse;

  // Directed instructions by retired-instruction count, off while script_length is 0
  reg [3:0] script_kind[0:SCRIPT_DEPTH-1];
  reg [39:0] script_addr[0:SCRIPT_DEPTH-1];
  reg [6:0] script_id[0:SCRIPT_DEPTH-1];
  reg [63:0] script_base;
  integer script_length;
  reg script_repeat;
  reg [6:0] rob_id[0:ROB_DEPTH-1];
  reg [6:0] sb_id[0:SB_DEPTH-1];
  reg [6:0] next_write_id;

  // Observations
  integer error_count;
  reg [8*128-1:0] error_text;
  integer retired_total;
  integer b_errors;
  integer r_errors;
  reg [63:0] first_run_cycle;
  reg [`CPO_IRQ_W-1:0] first_run_irq;
  integer releases;
  reg [63:0] drain_rise_cycle;
  reg [63:0] drain_ack_cycle;
  reg [63:0] flush_rise_cycle;
  reg [63:0] flush_ack_cycle;
  integer traps;
  reg [63:0] early_cycle;
  reg [63:0] early_ar_cycle;
  reg early_aw_waiting;
  reg early_ar_waiting;

  // Reorder buffer
  reg [3:0] rob_kind[0:ROB_DEPTH-1];
  reg [63:0] rob_pc[0:ROB_DEPTH-1];
  reg [63:0] rob_next_pc[0:ROB_DEPTH-1];
  reg [63:0] rob_next_seed[0:ROB_DEPTH-1];
  reg [31:0] rob_insn[0:ROB_DEPTH-1];
  reg [4:0] rob_rd[0:ROB_DEPTH-1];
  reg [63:0] rob_value[0:ROB_DEPTH-1];
  reg [63:0] rob_hash[0:ROB_DEPTH-1];
  reg [39:0] rob_addr[0:ROB_DEPTH-1];
  reg [2:0] rob_size[0:ROB_DEPTH-1];
  reg rob_done[0:ROB_DEPTH-1];
  reg rob_issued[0:ROB_DEPTH-1];
  reg [63:0] rob_data[0:ROB_DEPTH-1];
  integer rob_head;
  integer rob_count;
  integer issue_index;

  // Speculative front-end state
  reg [63:0] spec_pc;
  reg [63:0] spec_seed;
  reg [63:0] spec_reg[1:`TB_REGS];
  reg [63:0] spec_count;

  // Store buffer
  reg [3:0] sb_kind[0:SB_DEPTH-1];
  reg [39:0] sb_addr[0:SB_DEPTH-1];
  reg [2:0] sb_size[0:SB_DEPTH-1];
  reg [63:0] sb_data[0:SB_DEPTH-1];
  integer sb_head;
  integer sb_count;

  // Write-back lines, used only with write-through off
  reg dirty_valid[0:DIRTY_LINES-1];
  reg [33:0] dirty_line[0:DIRTY_LINES-1];
  reg [511:0] dirty_data[0:DIRTY_LINES-1];
  reg [63:0] dirty_mask[0:DIRTY_LINES-1];
  integer dirty_victim;

  // Write transactions between allocation and the last W beat. Those not yet shown on AW
  // still count against the 64-entry store buffer.
  reg [`CPO_ID_W-1:0] wq_id[0:WQ_DEPTH-1];
  reg [39:0] wq_addr[0:WQ_DEPTH-1];
  reg [7:0] wq_len[0:WQ_DEPTH-1];
  reg [2:0] wq_size[0:WQ_DEPTH-1];
  reg [3:0] wq_cache[0:WQ_DEPTH-1];
  reg [127:0] wq_data[0:WQ_DEPTH*4-1];
  reg [15:0] wq_strb[0:WQ_DEPTH*4-1];
  integer wq_alloc;
  integer wq_aw;
  integer wq_w;
  integer w_beat;

  // Outstanding writes
  reg ow_valid[0:MAX_WRITES-1];
  reg [`CPO_ID_W-1:0] ow_id[0:MAX_WRITES-1];
  reg [33:0] ow_line[0:MAX_WRITES-1];
  reg ow_dev[0:MAX_WRITES-1];
  integer ow_seq[0:MAX_WRITES-1];
  integer ow_count;
  integer write_seq;

  // Outstanding reads
  reg ord_valid[0:MAX_READS-1];
  reg [`CPO_ID_W-1:0] ord_id[0:MAX_READS-1];
  reg [33:0] ord_line[0:MAX_READS-1];
  reg [39:0] ord_addr[0:MAX_READS-1];
  reg [2:0] ord_size[0:MAX_READS-1];
  reg [8:0] ord_beats[0:MAX_READS-1];
  integer ord_rob[0:MAX_READS-1];
  reg ord_discard[0:MAX_READS-1];
  reg ord_dev[0:MAX_READS-1];
  reg ord_line_fill[0:MAX_READS-1];
  reg [63:0] ord_fold[0:MAX_READS-1];
  integer ord_seq[0:MAX_READS-1];
  integer ord_count;
  integer read_seq;

  // Outstanding transfers per line, device accesses and line fills
  reg [6:0] write_lines[0:1023];
  reg [6:0] read_lines[0:1023];
  integer device_count;
  integer fill_count;
  integer sb_device_stores;

  // A store held back by reads of its line, which stops new reads of that line
  reg store_waiting;
  reg [33:0] store_line;

  // Read address register
  reg ar_pending;
  reg [`CPO_ID_W-1:0] ar_id;
  reg [39:0] ar_addr;
  reg [7:0] ar_len;
  reg [2:0] ar_size;
  reg [3:0] ar_cache;

  // Run control
  reg draining;
  reg flushing;
  reg drain_done;
  reg flush_done;
  integer drain_timer;
  integer flush_timer;
  reg flush_clean;
  reg was_stopped;
  reg bready_next;
  reg rready_next;
  integer aw_hold;
  integer w_hold;
  integer ar_hold;
  reg inj_aw_live;
  reg inj_w_live;
  reg inj_ar_live;
  reg drain_ack_delay;

  // State port read pipeline
  reg st_pipe_valid[0:3];
  reg [63:0] st_pipe_data[0:3];

  // Retire beat under construction
  reg [WIDTH-1:0] rv;
  reg [WIDTH*64-1:0] rpc;
  reg [WIDTH*32-1:0] rinsn;
  reg [WIDTH*5-1:0] rrd;
  reg [WIDTH-1:0] rwen;
  reg [WIDTH*64-1:0] rwdata;
  integer slots;

  // A stalled state port stands for a broken core, so the block must time it out
  assign st_ready = drain_ack && !st_stall;

  // Report a protocol or model fault
  // A core whose own handshakes were disturbed on purpose can see responses out of step until
  // its next flush completes, so its protocol checks pause meanwhile.
  task automatic model_error(input [8*128-1:0] text);
    begin
      if (disturbed) $display("[%0d] core%0d ignored after an injected handshake fault: %0s", cycle,
                              core_index, text);
      else if (error_count == 0) error_text = text;
      if (!disturbed) begin
        error_count = error_count + 1;
        $display("[%0d] core%0d ERROR: %0s", cycle, core_index, text);
      end
    end
  endtask

  function automatic write_through;
    write_through = control_word[`CPO_CTRL_WRITE_THROUGH];
  endfunction

  // Region of a program counter
  function automatic [1:0] region_of(input [63:0] pc);
    region_of = pc[17:16];
  endfunction

  function automatic [63:0] code_base(input [1:0] region);
    code_base = `TB_CODE_BASE + {46'd0, region, 16'd0};
  endfunction

  function automatic [39:0] data_base(input [1:0] region);
    data_base = `TB_MEM_BASE + {24'd0, region, 14'd0};
  endfunction

  function automatic [63:0] next_seq_pc(input [63:0] pc);
    next_seq_pc = {pc[63:12], pc[11:0] + 12'd4};
  endfunction

  // Fill the boot image from a seed
  task automatic init_state(input [63:0] seed, input [1:0] region, input random_fill);
    integer word;
    reg [63:0] value;
    begin
      value = mix64(seed ^ (64'd1 + core_index));
      for (word = 0; word < IMAGE; word = word + 1) begin
        value = xorshift64(value + word);
        boot_image[word] = random_fill ? value : mix64(seed + word);
      end
      boot_image[`TB_W_PC] = code_base(region) | {52'd0, value[11:2], 2'b00};
      if (!random_fill) boot_image[`TB_W_PC] = code_base(region);
      boot_image[`TB_W_TAKEN] = 64'd0;
      boot_image[`TB_W_INSTRET] = 64'd0;
      for (word = 0; word < IMAGE; word = word + 1) image[word] = boot_image[word];
    end
  endtask

  // Program mix, in 1/1024 steps
  task automatic set_mix(input [9:0] load, input [9:0] load_line, input [9:0] store,
                         input [9:0] store_line, input [9:0] dev_load, input [9:0] dev_store,
                         input [9:0] branch, input [9:0] csr);
    begin
      mix_load = load;
      mix_load_line = load_line;
      mix_store = store;
      mix_store_line = store_line;
      mix_dev_load = dev_load;
      mix_dev_store = dev_store;
      mix_branch = branch;
      mix_csr = csr;
    end
  endtask

  task automatic inject(input [4:0] kind, input [63:0] at, input [9:0] word, input [5:0] bit_index,
                        input sticky);
    begin
      inj_kind = kind;
      inj_at = at;
      inj_word = word;
      inj_bit = bit_index;
      inj_sticky = sticky;
      inj_select = `TB_SEL_ANY;
      inj_armed = 1'b1;
      inj_cycle = 64'd0;
      inj_count = 0;
    end
  endtask

  task automatic inj_fired(input [63:0] when);
    begin
      if (inj_kind >= `TB_INJ_AW && inj_kind <= `TB_INJ_DRAIN_ACK) disturbed = 1'b1;
      if (inj_count == 0) inj_cycle = when;
      inj_count = inj_count + 1;
      if (!inj_sticky) inj_armed = 1'b0;
    end
  endtask

  function automatic inj_now(input [4:0] kind);
    inj_now = inj_armed && inj_kind == kind && cycle + 64'd1 >= inj_at;
  endfunction

  // Whether an access with these attributes is one the injection may hit
  function automatic inj_fits(input [3:0] cache);
    inj_fits = inj_select == `TB_SEL_ANY ||
        (inj_select == `TB_SEL_DEVICE && !cache[`CPO_CACHE_MODIFIABLE]) ||
        (inj_select == `TB_SEL_NORMAL && cache[`CPO_CACHE_MODIFIABLE]);
  endfunction

  // Script entry of an instruction count, or -1
  function automatic integer script_index(input [63:0] count);
    begin
      script_index = -1;
      if (script_length != 0 && count >= script_base) begin
        if (script_repeat) script_index = (count - script_base) % script_length;
        else if (count - script_base < script_length) script_index = count - script_base;
      end
    end
  endfunction

  task automatic script_entry(input integer index, input [3:0] kind, input [39:0] addr,
                              input [6:0] id);
    begin
      script_kind[index] = kind;
      script_addr[index] = addr;
      script_id[index] = id;
    end
  endtask

  task automatic script_start(input [63:0] base, input integer length, input repeat_script);
    begin
      script_base = base;
      script_repeat = repeat_script;
      script_length = length;
    end
  endtask

  // Nothing in flight and nothing to retire
  function automatic quiet;
    quiet = rob_count == 0 && sb_count == 0 && wq_alloc == wq_w && wq_alloc == wq_aw &&
        ow_count == 0 && ord_count == 0 && !ar_pending;
  endfunction

  // Print what the core still holds
  task automatic report_state;
    $display("[%0d] core%0d: rob %0d sb %0d writes %0d reads %0d queued writes %0d/%0d/%0d ar %b drain %b/%b flush %b/%b halted %b",
             cycle, core_index, rob_count, sb_count, ow_count, ord_count, wq_alloc, wq_aw, wq_w,
             ar_pending, draining, drain_done, flushing, flush_done, halted());
  endtask

  // Dirty write-back lines and issued device reads, for tests that start from them
  function automatic integer dirty_count;
    integer entry;
    begin
      dirty_count = 0;
      for (entry = 0; entry < DIRTY_LINES; entry = entry + 1)
        if (dirty_valid[entry]) dirty_count = dirty_count + 1;
    end
  endfunction

  function automatic device_read_waiting;
    integer entry;
    begin
      device_read_waiting = 1'b0;
      for (entry = 0; entry < MAX_READS; entry = entry + 1)
        if (ord_valid[entry] && ord_dev[entry]) device_read_waiting = 1'b1;
    end
  endfunction

  // Drive pseudo-random requests, readies and acks, as scan shifting would
  task automatic scramble_outputs;
    begin
      scramble_state = xorshift64(scramble_state ^ (64'd1 + core_index));
      m_axi_awvalid <= scramble_state[0];
      m_axi_awid <= scramble_state[13:8];
      m_axi_awaddr <= scramble_state[63:24];
      m_axi_awlen <= scramble_state[23:16];
      m_axi_awlock <= scramble_state[14];
      m_axi_awcache <= scramble_state[27:24];
      m_axi_wvalid <= scramble_state[1];
      m_axi_wdata <= {scramble_state, ~scramble_state};
      m_axi_wstrb <= scramble_state[47:32];
      m_axi_wlast <= scramble_state[2];
      m_axi_arvalid <= scramble_state[3];
      m_axi_arid <= scramble_state[21:16];
      m_axi_araddr <= scramble_state[55:16];
      m_axi_arlen <= scramble_state[31:24];
      m_axi_arcache <= scramble_state[35:32];
      bready_reg <= scramble_state[4];
      rready_reg <= scramble_state[5];
      drain_ack <= scramble_state[6];
      flush_ack <= scramble_state[7];
    end
  endtask

  function automatic halted;
    halted = spec_count >= halt_at;
  endfunction

  function automatic [33:0] line_of(input [39:0] addr);
    line_of = addr[39:6];
  endfunction

  function automatic [`CPO_ID_W-1:0] write_id(input [39:0] addr);
    write_id = {2'b01, addr[9:6] ^ addr[13:10]};
  endfunction

  function automatic [`CPO_ID_W-1:0] read_id(input [39:0] addr);
    read_id = {1'b0, addr[10:6] ^ addr[15:11]};
  endfunction

  function automatic write_to_line(input [33:0] line);
    write_to_line = write_lines[line[9:0]] != 7'd0;
  endfunction

  function automatic read_of_line(input [33:0] line);
    read_of_line = read_lines[line[9:0]] != 7'd0;
  endfunction

  function automatic device_busy;
    device_busy = device_count != 0;
  endfunction

  function automatic can_write(input [33:0] line, input dev);
    can_write = ow_count < MAX_WRITES && (wq_alloc - wq_w) < WQ_DEPTH &&
        (wq_alloc - wq_aw) < WQ_DEPTH && (dev || !read_of_line(line));
  endfunction

  // Allocate a write transaction
  task automatic new_write(input [39:0] addr, input [7:0] len, input [2:0] size, input dev);
    integer slot;
    integer index;
    reg placed;
    begin
      slot = wq_alloc % WQ_DEPTH;
      wq_id[slot] = next_write_id[6] ? next_write_id[5:0] : dev ? `TB_DEV_WID : write_id(addr);
      wq_addr[slot] = addr;
      wq_len[slot] = len;
      wq_size[slot] = size;
      wq_cache[slot] = dev ? 4'b0000 : 4'b1111;
      wq_lock[slot] = 1'b0;
      for (index = 0; index < 4; index = index + 1) begin
        wq_data[slot*4+index] = 128'd0;
        wq_strb[slot*4+index] = 16'd0;
      end
      wq_alloc = wq_alloc + 1;
      placed = 1'b0;
      for (index = 0; index < MAX_WRITES; index = index + 1)
        if (!ow_valid[index] && !placed) begin
          ow_valid[index] = 1'b1;
          ow_id[index] = wq_id[slot];
          ow_line[index] = line_of(addr);
          ow_dev[index] = dev;
          if (dev) device_count = device_count + 1;
          else write_lines[addr[15:6]] = write_lines[addr[15:6]] + 7'd1;
          ow_seq[index] = write_seq;
          write_seq = write_seq + 1;
          ow_count = ow_count + 1;
          placed = 1'b1;
        end
    end
  endtask

  function automatic integer last_write_slot;
    last_write_slot = (wq_alloc - 1) % WQ_DEPTH;
  endfunction

  // Write back one dirty line as a four-beat burst
  task automatic write_back(input integer entry);
    integer slot;
    integer beat;
    begin
      new_write({dirty_line[entry], 6'd0}, 8'd3, 3'd4, 1'b0);
      slot = last_write_slot();
      for (beat = 0; beat < 4; beat = beat + 1) begin
        wq_data[slot*4+beat] = dirty_data[entry][beat*128+:128];
        wq_strb[slot*4+beat] = dirty_mask[entry][beat*16+:16];
      end
      dirty_valid[entry] = 1'b0;
    end
  endtask

  // Discard un-retired work, keeping an issued device load at the head if asked
  task automatic squash(input keep_device_load);
    integer index;
    reg keep;
    begin
      keep = keep_device_load && rob_count > 0 && rob_kind[rob_head] == `TB_K_DLD &&
          rob_issued[rob_head];
      for (index = 0; index < MAX_READS; index = index + 1)
        if (ord_valid[index] && !(keep && ord_rob[index] == rob_head && ord_dev[index]))
          ord_discard[index] = 1'b1;
      spec_pc = image[`TB_W_PC];
      spec_seed = image[`TB_W_SEED];
      for (index = 1; index <= `TB_REGS; index = index + 1)
        spec_reg[index] = image[`TB_W_REG0+index-1];
      spec_count = image[`TB_W_INSTRET];
      if (keep) begin
        rob_count = 1;
        spec_pc = rob_next_pc[rob_head];
        spec_seed = rob_next_seed[rob_head];
        spec_count = spec_count + 64'd1;
        issue_index = (rob_head + 1) % ROB_DEPTH;
      end else begin
        rob_count = 0;
        issue_index = rob_head;
      end
    end
  endtask

  // Decode one instruction from the speculative state
  task automatic decode_one;
    integer slot;
    reg [63:0] hash;
    reg [9:0] pick;
    reg [3:0] kind;
    reg [4:0] rd;
    reg [4:0] rs;
    reg [63:0] source;
    reg [63:0] value;
    reg [63:0] next_pc;
    reg [39:0] addr;
    reg [2:0] size;
    reg [13:0] offset;
    reg [1:0] region;
    integer csr_span;
    integer entry;
    begin
      slot = (rob_head + rob_count) % ROB_DEPTH;
      hash = mix64(spec_pc ^ {spec_seed[31:0], spec_seed[63:32]});
      pick = hash[9:0];
      rd = (hash[12:10] == 3'd0) ? 5'd1 : {2'b00, hash[12:10]};
      rs = (hash[18:16] == 3'd0) ? 5'd7 : {2'b00, hash[18:16]};
      source = spec_reg[rs];
      region = region_of(spec_pc);
      next_pc = next_seq_pc(spec_pc);
      value = 64'd0;
      addr = 40'd0;
      size = 3'd0;

      // Choose the instruction kind
      if (pick < mix_load) kind = `TB_K_LD;
      else if (pick < mix_load + mix_load_line) kind = `TB_K_LDL;
      else if (pick < mix_load + mix_load_line + mix_store) kind = `TB_K_ST;
      else if (pick < mix_load + mix_load_line + mix_store + mix_store_line) kind = `TB_K_STL;
      else if (pick < mix_load + mix_load_line + mix_store + mix_store_line + mix_dev_load)
        kind = `TB_K_DLD;
      else if (pick < mix_load + mix_load_line + mix_store + mix_store_line + mix_dev_load +
                      mix_dev_store)
        kind = `TB_K_DST;
      else if (pick < mix_load + mix_load_line + mix_store + mix_store_line + mix_dev_load +
                      mix_dev_store + mix_branch)
        kind = `TB_K_BR;
      else if (pick < mix_load + mix_load_line + mix_store + mix_store_line + mix_dev_load +
                      mix_dev_store + mix_branch + mix_csr)
        kind = `TB_K_CSR;
      else kind = `TB_K_ALU;

      // Take the kind of a scripted instruction
      entry = script_index(spec_count);
      if (entry >= 0) kind = script_kind[entry];

      // Compute the address or result
      offset = hash[20] ? {2'b00, source[11:0] ^ hash[43:32]} : source[13:0] ^ hash[45:32];
      case (kind)
        `TB_K_LD, `TB_K_ST: begin
          size = hash[23:21] % 5;
          addr = data_base(region) + {26'd0, offset & ~((14'd1 << size) - 14'd1)};
        end
        `TB_K_LDL, `TB_K_STL: begin
          size = 3'd4;
          addr = data_base(region) + {26'd0, offset[13:6], 6'd0};
        end
        `TB_K_DLD, `TB_K_DST: begin
          size = 3'd3;
          addr = `TB_DEV_BASE + {30'd0, region, 8'd0} + {32'd0, hash[27:24] & dev_slots, 3'd0};
        end
        `TB_K_BR: next_pc = code_base(region) | {52'd0, hash[49:40], 2'b00};
        `TB_K_CSR: begin
          csr_span = (used_words > `TB_W_CSR0) ? used_words - `TB_W_CSR0 : 1;
          value = spec_reg[rd] ^ image[`TB_W_CSR0+(hash[31:24]%csr_span)];
          spec_reg[rd] = value;
        end
        default: begin
          value = mix64(source + hash);
          spec_reg[rd] = value;
        end
      endcase

      // Take the address of a scripted access
      rob_id[slot] = 7'd0;
      if (entry >= 0 && kind != `TB_K_ALU && kind != `TB_K_CSR && kind != `TB_K_BR) begin
        addr = script_addr[entry];
        size = (kind == `TB_K_LDL || kind == `TB_K_STL) ? 3'd4 : 3'd3;
        rob_id[slot] = script_id[entry];
      end

      // Fill the entry
      rob_kind[slot] = kind;
      rob_pc[slot] = spec_pc;
      rob_next_pc[slot] = next_pc;
      rob_next_seed[slot] = xorshift64(spec_seed);
      rob_insn[slot] = {hash[59:36], kind, 4'b0011};
      rob_rd[slot] = (kind == `TB_K_ALU || kind == `TB_K_CSR) ? rd : `TB_W_ACC;
      rob_value[slot] = (kind == `TB_K_ALU || kind == `TB_K_CSR) ? value : source;
      rob_hash[slot] = hash;
      rob_addr[slot] = addr;
      rob_size[slot] = size;
      rob_done[slot] = !(kind == `TB_K_LD || kind == `TB_K_LDL || kind == `TB_K_DLD);
      rob_issued[slot] = 1'b0;
      rob_data[slot] = 64'd0;
      rob_count = rob_count + 1;
      spec_pc = next_pc;
      spec_seed = xorshift64(spec_seed);
      spec_count = spec_count + 64'd1;
    end
  endtask

  // Place a retired instruction on the retire port
  task automatic put_slot(input [63:0] pc, input [31:0] insn, input [4:0] rd, input wen,
                          input [63:0] wdata);
    begin
      rv[slots] = 1'b1;
      rpc[slots*64+:64] = pc;
      rinsn[slots*32+:32] = insn;
      rrd[slots*5+:5] = rd;
      rwen[slots] = wen;
      rwdata[slots*64+:64] = wdata;
      slots = slots + 1;
    end
  endtask

  // Retire the head instruction
  task automatic retire_head;
    integer slot;
    reg [3:0] kind;
    reg [63:0] store_data;
    integer sb_slot;
    begin
      slot = rob_head;
      kind = rob_kind[slot];
      image[`TB_W_PC] = rob_next_pc[slot];
      image[`TB_W_SEED] = rob_next_seed[slot];
      image[`TB_W_INSTRET] = image[`TB_W_INSTRET] + 64'd1;
      case (kind)
        `TB_K_ALU, `TB_K_CSR: begin
          image[`TB_W_REG0+rob_rd[slot]-1] = rob_value[slot];
          put_slot(rob_pc[slot], rob_insn[slot], rob_rd[slot], 1'b1, rob_value[slot]);
        end
        `TB_K_LD, `TB_K_LDL, `TB_K_DLD: begin
          image[`TB_W_ACC] = mix64(image[`TB_W_ACC] ^ rob_data[slot]);
          put_slot(rob_pc[slot], rob_insn[slot], `TB_W_ACC, 1'b1, image[`TB_W_ACC]);
        end
        `TB_K_ST, `TB_K_STL, `TB_K_DST: begin
          store_data = mix64(image[`TB_W_ACC] ^ rob_value[slot] ^ rob_hash[slot]);
          sb_slot = (sb_head + sb_count) % SB_DEPTH;
          sb_kind[sb_slot] = kind;
          sb_addr[sb_slot] = rob_addr[slot];
          sb_size[sb_slot] = rob_size[slot];
          sb_data[sb_slot] = store_data;
          sb_id[sb_slot] = rob_id[slot];
          sb_count = sb_count + 1;
          if (kind == `TB_K_DST) sb_device_stores = sb_device_stores + 1;
          put_slot(rob_pc[slot], rob_insn[slot], 5'd0, 1'b0, store_data);
        end
        default: put_slot(rob_pc[slot], rob_insn[slot], 5'd0, 1'b0, 64'd0);
      endcase
      if (issue_index == rob_head) issue_index = (rob_head + 1) % ROB_DEPTH;
      rob_head = (rob_head + 1) % ROB_DEPTH;
      rob_count = rob_count - 1;
      retired_total = retired_total + 1;
    end
  endtask

  // Take a pending interrupt at the retire boundary
  task automatic take_trap(input [`CPO_IRQ_W-1:0] pending);
    integer level;
    integer chosen;
    reg [63:0] old_pc;
    begin
      chosen = 0;
      for (level = `CPO_IRQ_W - 1; level >= 0; level = level - 1) if (pending[level]) chosen = level;
      squash(1'b0);
      old_pc = image[`TB_W_PC];
      image[`TB_W_TAKEN][chosen] = 1'b1;
      image[`TB_W_PC] = code_base(region_of(old_pc)) | 64'hE00 | (chosen * 64'h40);
      image[`TB_W_INSTRET] = image[`TB_W_INSTRET] + 64'd1;
      squash(1'b0);
      put_slot(old_pc, {20'd0, chosen[3:0], `TB_K_TRAP, 4'b0011}, 5'd0, 1'b0,
               image[`TB_W_TAKEN]);
      traps = traps + 1;
      retired_total = retired_total + 1;
    end
  endtask

  task automatic hold_for_reads(input [33:0] line);
    begin
      store_waiting = 1'b1;
      store_line = line;
    end
  endtask

  // Move the store buffer head toward the port
  task automatic drain_store_buffer;
    reg [3:0] kind;
    reg [39:0] addr;
    reg [2:0] size;
    reg [63:0] data;
    integer entry;
    integer hit;
    integer free_entry;
    integer slot;
    integer beat;
    reg [15:0] mask;
    integer byte_index;
    reg [5:0] line_byte;
    begin
      store_waiting = 1'b0;
      if (sb_count > 0) begin
        kind = sb_kind[sb_head];
        addr = sb_addr[sb_head];
        size = sb_size[sb_head];
        data = sb_data[sb_head];
        case (kind)
          `TB_K_ST: begin
            if (write_through()) begin
              hold_for_reads(line_of(addr));
              if (can_write(line_of(addr), 1'b0)) begin
                next_write_id = sb_id[sb_head];
                new_write(addr, 8'd0, size, 1'b0);
                next_write_id = 7'd0;
                slot = last_write_slot();
                wq_data[slot*4] = {data, data};
                wq_strb[slot*4] = lane_mask(addr, size);
                sb_head = (sb_head + 1) % SB_DEPTH;
                sb_count = sb_count - 1;
              end
            end else begin
              hit = -1;
              free_entry = -1;
              for (entry = 0; entry < DIRTY_LINES; entry = entry + 1) begin
                if (dirty_valid[entry] && dirty_line[entry] == line_of(addr)) hit = entry;
                if (!dirty_valid[entry] && free_entry < 0) free_entry = entry;
              end
              if (hit < 0 && free_entry >= 0) begin
                hit = free_entry;
                dirty_valid[hit] = 1'b1;
                dirty_line[hit] = line_of(addr);
                dirty_data[hit] = 512'd0;
                dirty_mask[hit] = 64'd0;
              end
              if (hit >= 0) begin
                mask = lane_mask(addr, size);
                for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
                  if (mask[byte_index]) begin
                    line_byte = {addr[5:4], byte_index[3:0]};
                    dirty_data[hit][line_byte*8+:8] = data[(byte_index%8)*8+:8];
                    dirty_mask[hit][line_byte] = 1'b1;
                  end
                sb_head = (sb_head + 1) % SB_DEPTH;
                sb_count = sb_count - 1;
              end else begin
                hold_for_reads(dirty_line[dirty_victim]);
                if (can_write(dirty_line[dirty_victim], 1'b0)) begin
                  write_back(dirty_victim);
                  dirty_victim = (dirty_victim + 1) % DIRTY_LINES;
                end
              end
            end
          end
          `TB_K_STL: begin
            hold_for_reads(line_of(addr));
            if (can_write(line_of(addr), 1'b0)) begin
              for (entry = 0; entry < DIRTY_LINES; entry = entry + 1)
                if (dirty_valid[entry] && dirty_line[entry] == line_of(addr))
                  dirty_valid[entry] = 1'b0;
              next_write_id = sb_id[sb_head];
              new_write(addr, 8'd3, 3'd4, 1'b0);
              next_write_id = 7'd0;
              slot = last_write_slot();
              for (beat = 0; beat < 4; beat = beat + 1) begin
                wq_data[slot*4+beat] = {mix64(data ^ (2 * beat + 1)), mix64(data ^ (2 * beat))};
                wq_strb[slot*4+beat] = 16'hFFFF;
              end
              sb_head = (sb_head + 1) % SB_DEPTH;
              sb_count = sb_count - 1;
            end
          end
          default: begin
            if (can_write(line_of(addr), 1'b1) && !device_busy()) begin
              next_write_id = sb_id[sb_head];
              new_write(addr, 8'd0, size, 1'b1);
              next_write_id = 7'd0;
              slot = last_write_slot();
              wq_data[slot*4] = {data, data};
              wq_strb[slot*4] = lane_mask(addr, size);
              sb_head = (sb_head + 1) % SB_DEPTH;
              sb_count = sb_count - 1;
              sb_device_stores = sb_device_stores - 1;
            end
          end
        endcase
      end
    end
  endtask

  // Issue loads in program order
  task automatic issue_loads;
    integer scanned;
    integer offset_index;
    reg stop;
    reg [3:0] kind;
    integer entry;
    integer found;
    begin
      stop = ar_pending;
      scanned = 0;
      while (!stop && scanned < 16) begin
        offset_index = (issue_index - rob_head + ROB_DEPTH) % ROB_DEPTH;
        if (offset_index >= rob_count) stop = 1'b1;
        else begin
          kind = rob_kind[issue_index];
          if (kind == `TB_K_LD || kind == `TB_K_LDL || kind == `TB_K_DLD) begin
            if (ord_count >= MAX_READS) stop = 1'b1;
            else if (kind == `TB_K_LDL && fill_count >= FILL_BUFFERS) stop = 1'b1;
            else if (kind == `TB_K_DLD &&
                     (offset_index != 0 || device_busy() || sb_device_stores != 0))
              stop = 1'b1;
            else if (kind != `TB_K_DLD && (write_to_line(line_of(rob_addr[issue_index])) ||
                                            (store_waiting &&
                                             store_line == line_of(rob_addr[issue_index]))))
              stop = 1'b1;
            else begin
              found = -1;
              for (entry = 0; entry < MAX_READS; entry = entry + 1)
                if (!ord_valid[entry] && found < 0) found = entry;
              ord_valid[found] = 1'b1;
              ord_id[found] = rob_id[issue_index][6] ? rob_id[issue_index][5:0] :
                  (kind == `TB_K_DLD) ? `TB_DEV_RID : read_id(rob_addr[issue_index]);
              ord_line[found] = line_of(rob_addr[issue_index]);
              ord_addr[found] = rob_addr[issue_index];
              ord_size[found] = rob_size[issue_index];
              ord_beats[found] = (kind == `TB_K_LDL) ? 9'd4 : 9'd1;
              ord_rob[found] = issue_index;
              ord_discard[found] = 1'b0;
              ord_dev[found] = kind == `TB_K_DLD;
              ord_line_fill[found] = kind == `TB_K_LDL;
              ord_fold[found] = 64'd0;
              count_read(found, 1);
              ord_seq[found] = read_seq;
              read_seq = read_seq + 1;
              ord_count = ord_count + 1;
              rob_issued[issue_index] = 1'b1;
              ar_pending = 1'b1;
              ar_id = ord_id[found];
              ar_addr = rob_addr[issue_index];
              ar_len = (kind == `TB_K_LDL) ? 8'd3 : 8'd0;
              ar_size = rob_size[issue_index];
              ar_cache = (kind == `TB_K_DLD) ? 4'b0000 : 4'b1111;
              stop = 1'b1;
              issue_index = (issue_index + 1) % ROB_DEPTH;
            end
          end else issue_index = (issue_index + 1) % ROB_DEPTH;
        end
        scanned = scanned + 1;
      end
    end
  endtask

  // Keep the per-line, device and fill counts of outstanding reads
  task automatic count_read(input integer entry, input integer step);
    begin
      if (ord_dev[entry]) device_count = device_count + step;
      else read_lines[ord_line[entry][9:0]] = read_lines[ord_line[entry][9:0]] + step;
      if (ord_line_fill[entry]) fill_count = fill_count + step;
    end
  endtask

  // Take a write response
  task automatic take_b;
    integer index;
    integer oldest;
    begin
      oldest = -1;
      for (index = 0; index < MAX_WRITES; index = index + 1)
        if (ow_valid[index] && ow_id[index] == m_axi_bid &&
            (oldest < 0 || ow_seq[index] < ow_seq[oldest]))
          oldest = index;
      if (oldest < 0) model_error("B with no outstanding write of its ID");
      else begin
        ow_valid[oldest] = 1'b0;
        ow_count = ow_count - 1;
        if (ow_dev[oldest]) device_count = device_count - 1;
        else write_lines[ow_line[oldest][9:0]] = write_lines[ow_line[oldest][9:0]] - 7'd1;
      end
      if (m_axi_bresp != `CPO_RESP_OKAY) b_errors = b_errors + 1;
    end
  endtask

  // Take a read beat
  task automatic take_r;
    integer index;
    integer oldest;
    integer waiting;
    reg [127:0] masked;
    begin
      oldest = -1;
      waiting = ar_pending ? ar_slot() : -1;
      for (index = 0; index < MAX_READS; index = index + 1)
        if (ord_valid[index] && ord_id[index] == m_axi_rid && index != waiting &&
            (oldest < 0 || ord_seq[index] < ord_seq[oldest]))
          oldest = index;
      if (oldest < 0) model_error("R with no outstanding read of its ID");
      else begin
        probe_r_beat(oldest);
        if (m_axi_rlast != (ord_beats[oldest] == 9'd1)) model_error("RLAST on the wrong beat");
        if (m_axi_rresp != `CPO_RESP_OKAY) r_errors = r_errors + 1;
        masked = m_axi_rdata & strb_bits(ord_line_fill[oldest] ? 16'hFFFF :
                                         lane_mask(ord_addr[oldest], ord_size[oldest]));
        ord_fold[oldest] = mix64(ord_fold[oldest] ^ masked[63:0]) ^ mix64(masked[127:64] + 64'd1);
        if (ord_beats[oldest] != 9'd0) ord_beats[oldest] = ord_beats[oldest] - 9'd1;

        // A disturbed core ends each read at RLAST, because it may have let a beat pass
        if (disturbed ? m_axi_rlast : ord_beats[oldest] == 9'd0) begin
          if (!ord_discard[oldest]) begin
            rob_done[ord_rob[oldest]] = 1'b1;
            rob_data[ord_rob[oldest]] = ord_dev[oldest] ? masked[63:0] | masked[127:64] :
                ord_fold[oldest];
          end
          ord_valid[oldest] = 1'b0;
          ord_count = ord_count - 1;
          count_read(oldest, -1);
        end
      end
    end
  endtask

  // The outstanding-read slot of the address still waiting on AR
  function automatic integer ar_slot;
    integer index;
    integer newest;
    begin
      newest = -1;
      for (index = 0; index < MAX_READS; index = index + 1)
        if (ord_valid[index] && (newest < 0 || ord_seq[index] > ord_seq[newest])) newest = index;
      ar_slot = newest;
    end
  endfunction

  // Clear everything but the architectural state
  task automatic reset_model;
    integer index;
    begin
      for (index = 0; index < IMAGE; index = index + 1) image[index] = boot_image[index];
      control_word = 64'd0;
      for (index = 0; index < PROBES; index = index + 1) begin
        probe_armed[index] = 1'b0;
        probe_pending[index] = 1'b0;
      end
      rob_head = 0;
      rob_count = 0;
      issue_index = 0;
      sb_head = 0;
      sb_count = 0;
      wq_alloc = 0;
      wq_aw = 0;
      wq_w = 0;
      w_beat = 0;
      ow_count = 0;
      ord_count = 0;
      write_seq = 0;
      read_seq = 0;
      for (index = 0; index < MAX_WRITES; index = index + 1) ow_valid[index] = 1'b0;
      for (index = 0; index < MAX_READS; index = index + 1) ord_valid[index] = 1'b0;
      for (index = 0; index < DIRTY_LINES; index = index + 1) dirty_valid[index] = 1'b0;
      for (index = 0; index < ROB_DEPTH; index = index + 1) rob_id[index] = 7'd0;
      for (index = 0; index < SB_DEPTH; index = index + 1) sb_id[index] = 7'd0;
      for (index = 0; index < 1024; index = index + 1) begin
        write_lines[index] = 7'd0;
        read_lines[index] = 7'd0;
      end
      device_count = 0;
      fill_count = 0;
      sb_device_stores = 0;
      for (index = 0; index < 4; index = index + 1) st_pipe_valid[index] = 1'b0;
      dirty_victim = 0;
      store_waiting = 1'b0;
      ar_pending = 1'b0;
      ar_lock = 1'b0;
      excl_step = 0;
      draining = 1'b0;
      flushing = 1'b0;
      drain_done = 1'b0;
      flush_done = 1'b0;
      drain_timer = 0;
      flush_timer = 0;
      flush_clean = 1'b0;
      was_stopped = 1'b0;
      aw_hold = 0;
      w_hold = 0;
      ar_hold = 0;
      inj_aw_live = 1'b0;
      inj_w_live = 1'b0;
      inj_ar_live = 1'b0;
      drain_ack_delay = 1'b0;
      squash(1'b0);
    end
  endtask

  // Drive the request channels, readies and retire port from the model state
  task automatic present_outputs(input aw_fire, input w_fire, input ar_fire);
    integer slot;
    reg aw_show;
    reg w_show;
    reg ar_show;
    begin
      // Present the write address
      aw_show = wq_aw < wq_alloc;
      if (aw_show && (!m_axi_awvalid || aw_fire)) begin
        if (aw_hold == 0 && inj_now(`TB_INJ_AWVALID) && inj_fits(wq_cache[wq_aw%WQ_DEPTH])) begin
          aw_hold = 1;
          inj_fired(cycle + 64'd1);
        end
      end
      if (aw_hold > 0) begin
        aw_show = 1'b0;
        aw_hold = aw_hold - 1;
      end
      slot = wq_aw % WQ_DEPTH;
      if (aw_show && !inj_aw_live && inj_now(`TB_INJ_AW) && inj_fits(wq_cache[slot])) begin
        inj_aw_live = 1'b1;
        inj_fired(cycle + 64'd1);
      end
      m_axi_awvalid <= aw_show;
      m_axi_awid <= wq_id[slot];
      m_axi_awaddr <= wq_addr[slot] ^ (inj_aw_live ? 40'h40 : 40'h0);
      m_axi_awlen <= wq_len[slot];
      m_axi_awsize <= wq_size[slot];
      m_axi_awburst <= `CPO_BURST_INCR;
      m_axi_awlock <= wq_lock[slot];
      m_axi_awcache <= wq_cache[slot];
      m_axi_awprot <= 3'b000;

      // Present write data once its address is shown
      slot = wq_w % WQ_DEPTH;
      w_show = wq_w < wq_alloc && (wq_w < wq_aw || (wq_w == wq_aw && aw_show));
      if (w_show && (!m_axi_wvalid || w_fire)) begin
        if (w_hold == 0 && inj_now(`TB_INJ_WVALID) && inj_fits(wq_cache[slot])) begin
          w_hold = 1;
          inj_fired(cycle + 64'd1);
        end
      end
      if (w_hold > 0) begin
        w_show = 1'b0;
        w_hold = w_hold - 1;
      end
      if (w_show && !inj_w_live && inj_now(`TB_INJ_W) && inj_fits(wq_cache[slot])) begin
        inj_w_live = 1'b1;
        inj_fired(cycle + 64'd1);
      end
      m_axi_wvalid <= w_show;
      m_axi_wdata <= wq_data[slot*4+w_beat] ^ {127'd0, inj_w_live};
      m_axi_wstrb <= wq_strb[slot*4+w_beat];
      m_axi_wlast <= w_beat == wq_len[slot];

      // Present the read address
      ar_show = ar_pending;
      if (ar_show && (!m_axi_arvalid || ar_fire)) begin
        if (ar_hold == 0 && inj_now(`TB_INJ_ARVALID) && inj_fits(ar_cache)) begin
          ar_hold = 1;
          inj_fired(cycle + 64'd1);
        end
      end
      if (ar_hold > 0) begin
        ar_show = 1'b0;
        ar_hold = ar_hold - 1;
      end
      if (ar_show && !inj_ar_live && inj_now(`TB_INJ_AR) && inj_fits(ar_cache)) begin
        inj_ar_live = 1'b1;
        inj_fired(cycle + 64'd1);
      end
      m_axi_arvalid <= ar_show;
      m_axi_arid <= ar_id;
      m_axi_araddr <= ar_addr ^ (inj_ar_live ? 40'h40 : 40'h0);
      m_axi_arlen <= ar_len;
      m_axi_arsize <= ar_size;
      m_axi_arburst <= `CPO_BURST_INCR;
      m_axi_arlock <= ar_lock;
      m_axi_arcache <= ar_cache;
      m_axi_arprot <= 3'b000;

      // Response readies
      bready_next = 1'b1;
      rready_next = 1'b1;
      if (inj_now(`TB_INJ_BREADY) && m_axi_bvalid) begin
        bready_next = 1'b0;
        inj_fired(cycle + 64'd1);
      end
      if (inj_now(`TB_INJ_RREADY) && m_axi_rvalid &&
          (inj_select != `TB_SEL_MID_BURST || !m_axi_rlast)) begin
        rready_next = 1'b0;
        inj_fired(cycle + 64'd1);
      end
      bready_reg <= bready_next;
      rready_reg <= rready_next;

      // Retire port
      if (slots > 0 && inj_now(`TB_INJ_RETIRE)) begin
        rwdata[inj_bit] = ~rwdata[inj_bit];
        inj_fired(cycle + 64'd1);
      end
      if (slots > 0 && inj_now(`TB_INJ_RET_FIELD)) begin
        case (inj_word[1:0])
          2'd0: rpc[inj_bit] = ~rpc[inj_bit];
          2'd1: rinsn[inj_bit%32] = ~rinsn[inj_bit%32];
          2'd2: rrd[inj_bit%5] = ~rrd[inj_bit%5];
          default: rwen[0] = ~rwen[0];
        endcase
        inj_fired(cycle + 64'd1);
      end
      ret_valid <= rv;
      ret_pc <= rpc;
      ret_insn <= rinsn;
      ret_rd <= rrd;
      ret_wen <= rwen;
      ret_wdata <= rwdata;
    end
  endtask

  // Arm a probe read, shown on AR from cycle 'at' once the channel is free
  task automatic probe_arm(input integer index, input [63:0] at, input [5:0] id, input [39:0] addr,
                           input [7:0] len, input [2:0] size, input lock);
    integer beat;
    begin
      probe_at[index] = at;
      probe_id[index] = id;
      probe_addr[index] = addr;
      probe_len[index] = len;
      probe_size[index] = size;
      probe_lock[index] = lock;
      probe_taken[index] = 64'hFFFF_FFFF_FFFF_FFFF;
      probe_done_at[index] = 64'hFFFF_FFFF_FFFF_FFFF;
      probe_beats[index] = 0;
      probe_slverr[index] = 0;
      probe_other_resp[index] = 0;
      probe_last_bad[index] = 0;
      for (beat = 0; beat < 4; beat = beat + 1) probe_data[index*4+beat] = 128'd0;
      probe_pending[index] = 1'b0;
      probe_armed[index] = 1'b1;
    end
  endtask

  // Issue the first armed probe that is due
  task automatic probe_issue;
    integer index;
    integer found;
    integer entry;
    reg issued;
    begin
      issued = 1'b0;
      for (index = 0; index < PROBES; index = index + 1)
        if (!issued && probe_armed[index] && cycle + 64'd1 >= probe_at[index]) begin
          found = 0;
          for (entry = MAX_READS - 1; entry >= 0; entry = entry - 1) if (!ord_valid[entry]) found = entry;
          ord_valid[found] = 1'b1;
          ord_id[found] = probe_id[index];
          ord_addr[found] = probe_addr[index];
          ord_line[found] = line_of(probe_addr[index]);
          ord_size[found] = probe_size[index];
          ord_beats[found] = {1'b0, probe_len[index]} + 9'd1;
          ord_rob[found] = 0;
          ord_discard[found] = 1'b1;
          ord_dev[found] = 1'b0;
          ord_line_fill[found] = 1'b0;
          ord_fold[found] = 64'd0;
          count_read(found, 1);
          ord_seq[found] = read_seq;
          read_seq = read_seq + 1;
          ord_count = ord_count + 1;
          ar_pending = 1'b1;
          ar_lock = probe_lock[index];
          ar_id = probe_id[index];
          ar_addr = probe_addr[index];
          ar_len = probe_len[index];
          ar_size = probe_size[index];
          ar_cache = 4'b1111;
          probe_slot[index] = found;
          probe_armed[index] = 1'b0;
          probe_pending[index] = 1'b1;
          issued = 1'b1;
        end
    end
  endtask

  // Note the cycle in which a probe's AR is taken
  task automatic probe_ar_taken;
    integer index;
    begin
      for (index = 0; index < PROBES; index = index + 1)
        if (probe_pending[index] && probe_taken[index] == 64'hFFFF_FFFF_FFFF_FFFF &&
            ar_slot() == probe_slot[index])
          probe_taken[index] = cycle;
    end
  endtask

  // Record a beat of a probe read
  task automatic probe_r_beat(input integer entry);
    integer index;
    begin
      for (index = 0; index < PROBES; index = index + 1)
        if (probe_pending[index] && probe_slot[index] == entry) begin
          if (probe_beats[index] < 4) probe_data[index*4+probe_beats[index]] = m_axi_rdata;
          if (m_axi_rresp == `CPO_RESP_SLVERR) probe_slverr[index] = probe_slverr[index] + 1;
          else if (m_axi_rresp != `CPO_RESP_OKAY && !(probe_lock[index] &&
                                                      m_axi_rresp == `CPO_RESP_EXOKAY))
            probe_other_resp[index] = probe_other_resp[index] + 1;
          if (m_axi_rlast != (probe_beats[index] == probe_len[index]))
            probe_last_bad[index] = probe_last_bad[index] + 1;
          probe_beats[index] = probe_beats[index] + 1;
          if (m_axi_rlast || probe_beats[index] > probe_len[index]) begin
            probe_pending[index] = 1'b0;
            probe_done_at[index] = cycle;
          end
        end
    end
  endtask

  // Issue a read that the program never made, with its data dropped on return
  task automatic extra_read;
    integer found;
    integer entry;
    begin
      found = 0;
      for (entry = MAX_READS - 1; entry >= 0; entry = entry - 1) if (!ord_valid[entry]) found = entry;
      ord_valid[found] = 1'b1;
      ord_id[found] = `TB_EXTRA_RID;
      ord_addr[found] = data_base(region_of(image[`TB_W_PC])) + 40'h3F80;
      ord_line[found] = line_of(ord_addr[found]);
      ord_size[found] = 3'd4;
      ord_beats[found] = 9'd1;
      ord_rob[found] = 0;
      ord_discard[found] = 1'b1;
      ord_dev[found] = 1'b0;
      ord_line_fill[found] = 1'b0;
      ord_fold[found] = 64'd0;
      count_read(found, 1);
      ord_seq[found] = read_seq;
      read_seq = read_seq + 1;
      ord_count = ord_count + 1;
      ar_pending = 1'b1;
      ar_id = ord_id[found];
      ar_addr = ord_addr[found];
      ar_len = 8'd0;
      ar_size = 3'd4;
      ar_cache = 4'b1111;
    end
  endtask

  task automatic start_exclusive(input [39:0] addr, input reserve);
    begin
      excl_addr = addr;
      excl_done = 1'b0;
      excl_step = reserve ? 1 : 3;
    end
  endtask

  // Step the exclusive access: read with AxLOCK, then a 16-byte write with AxLOCK
  task automatic step_exclusive(input r_fire, input b_fire);
    integer found;
    integer entry;
    integer slot;
    begin
      if (excl_step == 1 && !ar_pending) begin
        found = 0;
        for (entry = MAX_READS - 1; entry >= 0; entry = entry - 1) if (!ord_valid[entry]) found = entry;
        ord_valid[found] = 1'b1;
        ord_id[found] = read_id(excl_addr);
        ord_line[found] = line_of(excl_addr);
        ord_addr[found] = excl_addr;
        ord_size[found] = 3'd4;
        ord_beats[found] = 9'd1;
        ord_rob[found] = 0;
        ord_discard[found] = 1'b1;
        ord_dev[found] = 1'b0;
        ord_line_fill[found] = 1'b0;
        ord_fold[found] = 64'd0;
        count_read(found, 1);
        ord_seq[found] = read_seq;
        read_seq = read_seq + 1;
        ord_count = ord_count + 1;
        ar_pending = 1'b1;
        ar_lock = 1'b1;
        ar_id = ord_id[found];
        ar_addr = excl_addr;
        ar_len = 8'd0;
        ar_size = 3'd4;
        ar_cache = 4'b1111;
        excl_step = 2;
      end else if (excl_step == 2 && r_fire && m_axi_rid == read_id(excl_addr)) begin
        excl_rresp = m_axi_rresp;
        excl_step = 3;
      end else if (excl_step == 3 && can_write(line_of(excl_addr), 1'b0)) begin
        new_write(excl_addr, 8'd0, 3'd4, 1'b0);
        slot = last_write_slot();
        wq_data[slot*4] = {mix64(excl_addr), mix64(~excl_addr)};
        wq_strb[slot*4] = 16'hFFFF;
        wq_lock[slot] = 1'b1;
        excl_step = 4;
      end else if (excl_step == 4 && b_fire && m_axi_bid == write_id(excl_addr)) begin
        excl_bresp = m_axi_bresp;
        excl_step = 0;
        excl_done = 1'b1;
      end
    end
  endtask

  // Offer a store and a load in the first cycle after reset
  task automatic offer_early;
    reg [39:0] addr;
    integer slot;
    integer found;
    integer entry;
    begin
      addr = data_base(region_of(image[`TB_W_PC])) + 40'h3FF0;
      new_write(addr, 8'd0, 3'd4, 1'b0);
      slot = last_write_slot();
      wq_data[slot*4] = {mix64(64'hEA + core_index), mix64(64'hAE + core_index)};
      wq_strb[slot*4] = 16'hFFFF;
      found = 0;
      for (entry = MAX_READS - 1; entry >= 0; entry = entry - 1) if (!ord_valid[entry]) found = entry;
      ord_valid[found] = 1'b1;
      ord_id[found] = read_id(addr - 40'h40);
      ord_line[found] = line_of(addr - 40'h40);
      ord_addr[found] = addr - 40'h40;
      ord_size[found] = 3'd4;
      ord_beats[found] = 9'd1;
      ord_rob[found] = 0;
      ord_discard[found] = 1'b1;
      ord_dev[found] = 1'b0;
      ord_line_fill[found] = 1'b0;
      ord_fold[found] = 64'd0;
      count_read(found, 1);
      ord_seq[found] = read_seq;
      read_seq = read_seq + 1;
      ord_count = ord_count + 1;
      ar_pending = 1'b1;
      ar_id = ord_id[found];
      ar_addr = ord_addr[found];
      ar_len = 8'd0;
      ar_size = 3'd4;
      ar_cache = 4'b1111;
      early_aw_waiting = 1'b1;
      early_ar_waiting = 1'b1;
    end
  endtask

  initial begin
    error_count = 0;
    error_text = "";
    retired_total = 0;
    b_errors = 0;
    r_errors = 0;
    releases = 0;
    traps = 0;
    first_run_cycle = 64'd0;
    first_run_irq = '0;
    drain_rise_cycle = 64'd0;
    drain_ack_cycle = 64'd0;
    flush_rise_cycle = 64'd0;
    flush_ack_cycle = 64'd0;
    inj_kind = `TB_INJ_NONE;
    inj_armed = 1'b0;
    disturbed = 1'b0;
    inj_sticky = 1'b0;
    inj_count = 0;
    inj_cycle = 64'd0;
    inj_at = 64'd0;
    inj_word = 10'd0;
    inj_bit = 6'd0;
    inj_select = `TB_SEL_ANY;
    flush_pulse = 1'b0;
    script_base = 64'd0;
    script_length = 0;
    script_repeat = 1'b0;
    next_write_id = 7'd0;
    hang_drain = 1'b0;
    hang_flush = 1'b0;
    hang_state = 1'b0;
    st_stall = 1'b0;
    early_offer = 1'b0;
    dev_slots = 4'hF;
    core_reset = 1'b0;
    scramble = 1'b0;
    scramble_state = 64'd0;
    excl_done = 1'b0;
    excl_rresp = 2'b00;
    excl_bresp = 2'b00;
    early_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    early_ar_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    early_aw_waiting = 1'b0;
    early_ar_waiting = 1'b0;
    halt_at = 64'hFFFF_FFFF_FFFF_FFFF;
    used_words = 10'd64;
    set_mix(10'd120, 10'd40, 10'd120, 10'd30, 10'd0, 10'd0, 10'd60, 10'd60);
    init_state(64'd1, 2'd0, 1'b0);
    reset_model();
    m_axi_awvalid = 1'b0;
    m_axi_wvalid = 1'b0;
    m_axi_arvalid = 1'b0;
    bready_reg = 1'b0;
    rready_reg = 1'b0;
    bready_drop = 1'b0;
    rready_drop = 1'b0;
    ret_valid = '0;
    ret_pc = '0;
    ret_insn = '0;
    ret_rd = '0;
    ret_wen = '0;
    ret_wdata = '0;
    drain_ack = 1'b0;
    flush_ack = 1'b0;
    st_rvalid = 1'b0;
    st_rdata = 64'd0;
  end

  // Cycle behaviour
  always @(posedge clk) begin : step
    reg aw_fire;
    reg w_fire;
    reg ar_fire;
    reg b_fire;
    reg r_fire;
    reg st_fire;
    integer index;
    integer slot;
    reg [`CPO_IRQ_W-1:0] pending;
    reg [63:0] word_value;
    reg stopped;
    reg ack_ready;
    integer decoded;

    rv = '0;
    rpc = '0;
    rinsn = '0;
    rrd = '0;
    rwen = '0;
    rwdata = '0;
    slots = 0;

    if (!rst_n) begin
      reset_model();
      if (early_offer) begin
        early_offer = 1'b0;
        offer_early();
      end
      present_outputs(1'b0, 1'b0, 1'b0);
      drain_ack <= 1'b0;
      flush_ack <= 1'b0;
      st_rvalid <= 1'b0;
      st_rdata <= 64'd0;
    end else if (core_reset) begin
      // A reset of the core alone also ends a disturbed state, so every check runs again
      reset_model();
      disturbed = 1'b0;
      if (m_axi_awready || m_axi_wready || m_axi_arready || m_axi_bvalid || m_axi_rvalid)
        model_error("the block offered a transfer to a core held in its own reset");
      present_outputs(1'b0, 1'b0, 1'b0);
      drain_ack <= 1'b0;
      flush_ack <= 1'b0;
      st_rvalid <= 1'b0;
      st_rdata <= 64'd0;
      if (scramble) scramble_outputs();
    end else begin
      aw_fire = m_axi_awvalid && m_axi_awready;
      w_fire = m_axi_wvalid && m_axi_wready;
      ar_fire = m_axi_arvalid && m_axi_arready;
      b_fire = m_axi_bvalid && m_axi_bready;
      r_fire = m_axi_rvalid && m_axi_rready;
      st_fire = st_valid && drain_ack && !st_stall;

      // Take responses
      if (b_fire) take_b();
      if (r_fire) take_r();

      // Advance the request channels
      if (aw_fire && early_aw_waiting) begin
        early_cycle = cycle;
        early_aw_waiting = 1'b0;
      end
      if (ar_fire && early_ar_waiting) begin
        early_ar_cycle = cycle;
        early_ar_waiting = 1'b0;
      end
      if (aw_fire) begin
        wq_aw = wq_aw + 1;
          inj_aw_live = 1'b0;
      end
      if (w_fire) begin
        inj_w_live = 1'b0;
          if (m_axi_wlast != (w_beat == wq_len[wq_w%WQ_DEPTH]))
          model_error("internal W beat count");
        if (w_beat == wq_len[wq_w%WQ_DEPTH]) begin
          wq_w = wq_w + 1;
          w_beat = 0;
        end else w_beat = w_beat + 1;
      end
      if (ar_fire) begin
        probe_ar_taken();
        ar_pending = 1'b0;
        ar_lock = 1'b0;
          inj_ar_live = 1'b0;
      end

      // Serve the state port
      for (index = 3; index > 0; index = index - 1) begin
        st_pipe_valid[index] = st_pipe_valid[index-1];
        st_pipe_data[index] = st_pipe_data[index-1];
      end
      st_pipe_valid[0] = 1'b0;
      if (st_fire) begin
        if (st_write) begin
          if (st_addr < IMAGE) image[st_addr] = st_wdata;
          else if (st_addr == `CPO_ST_CTRL_WORD) control_word = st_wdata;
        end else begin
          word_value = (st_addr < IMAGE) ? image[st_addr] :
              (st_addr == `CPO_ST_CTRL_WORD) ? control_word : 64'd0;
          if (inj_now(`TB_INJ_ST_RDATA) && st_addr == inj_word) begin
            word_value[inj_bit] = ~word_value[inj_bit];
            inj_fired(cycle + st_latency);
          end
          st_pipe_valid[0] = 1'b1;
          st_pipe_data[0] = word_value;
        end
      end

      // Follow the drain and flush requests
      if (drain_req && !draining) begin
        draining = 1'b1;
        drain_done = 1'b0;
        drain_timer = DRAIN_CYCLES;
        drain_rise_cycle = cycle;
        squash(1'b1);
      end
      if (!drain_req && draining) begin
        draining = 1'b0;
        drain_done = 1'b0;
        drain_ack_delay = 1'b0;
        if (rob_count == 0) squash(1'b0);
      end
      if (flush_req && !flushing) begin
        flushing = 1'b1;
        flush_done = 1'b0;
        flush_clean = 1'b0;
        flush_timer = FLUSH_CYCLES;
        flush_rise_cycle = cycle;
        squash(1'b0);
      end
      if (!flush_req && flushing) begin
        flushing = 1'b0;
        flush_done = 1'b0;
        if (!draining) squash(1'b0);
      end
      stopped = draining || flushing;

      // Record the first running cycle after a stop
      if (!stopped && was_stopped) begin
        first_run_cycle = cycle;
        first_run_irq = irq;
        releases = releases + 1;
      end
      was_stopped = stopped;

      // Take an interrupt or retire
      if (!stopped) begin
        image[`TB_W_TAKEN][`CPO_IRQ_W-1:0] = image[`TB_W_TAKEN][`CPO_IRQ_W-1:0] & irq;
        pending = irq & ~image[`TB_W_TAKEN][`CPO_IRQ_W-1:0];
        if (pending != '0 && !(rob_count > 0 && rob_kind[rob_head] == `TB_K_DLD &&
                               rob_issued[rob_head]))
          take_trap(pending);
        else
          while (slots < WIDTH && rob_count > 0 && rob_done[rob_head] &&
                 !((rob_kind[rob_head] == `TB_K_ST || rob_kind[rob_head] == `TB_K_STL ||
                    rob_kind[rob_head] == `TB_K_DST) &&
                   sb_count + (wq_alloc - wq_aw) >= SB_DEPTH))
            retire_head();
      end else if (draining && !flushing && !write_through() && rob_count > 0 &&
                   rob_kind[rob_head] == `TB_K_DLD && rob_done[rob_head])
        retire_head();

      // Empty the store buffer, then clean the L1D during a flush
      drain_store_buffer();
      if (flushing && !flush_clean && sb_count == 0) begin
        slot = -1;
        for (index = 0; index < DIRTY_LINES; index = index + 1)
          if (dirty_valid[index] && slot < 0) slot = index;
        if (slot < 0) flush_clean = 1'b1;
        else if (can_write(dirty_line[slot], 1'b0)) write_back(slot);
      end

      // Issue loads and decode ahead
      if (!stopped) begin
        if (!ar_pending && ord_count < MAX_READS) probe_issue();
        if (!ar_pending && ord_count < MAX_READS && inj_now(`TB_INJ_EXTRA_AR)) begin
          extra_read();
          inj_fired(cycle + 64'd1);
        end

        // Flip a register or the PC and restart fetch from it, as a trap would
        if (!(rob_count > 0 && rob_kind[rob_head] == `TB_K_DLD && rob_issued[rob_head])) begin
          if (inj_now(`TB_INJ_REG)) begin
            image[`TB_W_REG0+inj_word%`TB_REGS][inj_bit] =
                ~image[`TB_W_REG0+inj_word%`TB_REGS][inj_bit];
            squash(1'b0);
            inj_fired(cycle + 64'd1);
          end
          if (inj_now(`TB_INJ_PC)) begin
            image[`TB_W_PC][inj_bit%10+2] = ~image[`TB_W_PC][inj_bit%10+2];
            squash(1'b0);
            inj_fired(cycle + 64'd1);
          end
        end
        issue_loads();
        decoded = 0;
        while (decoded < WIDTH && rob_count < ROB_DEPTH && !halted()) begin
          decode_one();
          decoded = decoded + 1;
        end
      end

      // Acknowledge a finished drain
      if (draining && drain_timer > 0) drain_timer = drain_timer - 1;
      ack_ready = draining && drain_timer == 0 && sb_count == 0 && wq_alloc == wq_w &&
          wq_alloc == wq_aw && ow_count == 0 && !hang_drain &&
          (rob_count == 0 || (write_through() && rob_count == 1 && rob_kind[rob_head] == `TB_K_DLD));
      if (ord_count != ((write_through() && rob_count == 1 && rob_kind[rob_head] == `TB_K_DLD &&
                         rob_issued[rob_head] && !rob_done[rob_head]) ? 1 : 0))
        ack_ready = 1'b0;
      if (ack_ready && !drain_done && inj_now(`TB_INJ_DRAIN_ACK) && !drain_ack_delay) begin
        drain_ack_delay = 1'b1;
        inj_fired(cycle + 64'd1);
        ack_ready = 1'b0;
      end
      if (ack_ready && !drain_done) begin
        drain_done = 1'b1;
        drain_ack_cycle = cycle + 64'd1;
      end

      // Acknowledge a finished flush
      if (flushing && flush_clean && !flush_done && sb_count == 0 && wq_alloc == wq_w &&
          wq_alloc == wq_aw && ow_count == 0 && ord_count == 0 && !ar_pending) begin
        if (flush_timer > 0) flush_timer = flush_timer - 1;
        else if (!hang_flush) begin
          flush_done = 1'b1;
          disturbed = 1'b0;
          flush_ack_cycle = cycle + 64'd1;
        end
      end

      // Pulse flush_ack once while running
      flush_pulse = 1'b0;
      if (!stopped && !flush_done && inj_now(`TB_INJ_FLUSH_ACK)) begin
        flush_pulse = 1'b1;
        inj_fired(cycle + 64'd1);
      end

      // Corrupt the architectural state
      if (!stopped && inj_now(`TB_INJ_STATE)) begin
        image[inj_word][inj_bit] = ~image[inj_word][inj_bit];
        inj_fired(cycle + 64'd1);
      end

      if (excl_step != 0) step_exclusive(r_fire, b_fire);
      present_outputs(aw_fire, w_fire, ar_fire);

      // Handshake outputs
      drain_ack <= drain_done;
      flush_ack <= flush_done || flush_pulse;
      st_rvalid <= st_pipe_valid[st_latency-1] && !hang_state;
      st_rdata <= st_pipe_data[st_latency-1];
      if (scramble) scramble_outputs();
    end
  end

endmodule
