// Fabric memory and device model

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_axi_mem (
    input wire clk,
    input wire rst_n,
    input wire [63:0] cycle,
    input wire port_index,

    input wire [`CPO_FID_W-1:0] s_axi_awid,
    input wire [`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [`CPO_BURST_W-1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [`CPO_PROT_W-1:0] s_axi_awprot,
    input wire s_axi_awvalid,
    output reg s_axi_awready,
    input wire [`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output reg s_axi_wready,
    output reg [`CPO_FID_W-1:0] s_axi_bid,
    output reg [`CPO_RESP_W-1:0] s_axi_bresp,
    output reg s_axi_bvalid,
    input wire s_axi_bready,
    input wire [`CPO_FID_W-1:0] s_axi_arid,
    input wire [`CPO_ADDR_W-1:0] s_axi_araddr,
    input wire [`CPO_LEN_W-1:0] s_axi_arlen,
    input wire [`CPO_SIZE_W-1:0] s_axi_arsize,
    input wire [`CPO_BURST_W-1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [`CPO_CACHE_W-1:0] s_axi_arcache,
    input wire [`CPO_PROT_W-1:0] s_axi_arprot,
    input wire s_axi_arvalid,
    output reg s_axi_arready,
    output reg [`CPO_FID_W-1:0] s_axi_rid,
    output reg [`CPO_DATA_W-1:0] s_axi_rdata,
    output reg [`CPO_RESP_W-1:0] s_axi_rresp,
    output reg s_axi_rlast,
    output reg s_axi_rvalid,
    input wire s_axi_rready
);

  `include "tb_func.svh"

  // Keep one compiled copy of the model for all its instances
  /* verilator no_inline_module */

  localparam SLOTS = 1024;
  localparam LOG_DEPTH = 4096;

  // Contents
  reg [127:0] mem[0:`TB_MEM_BEATS-1];

  // Knobs
  reg [9:0] ready_permille;
  integer latency_min;
  integer latency_max;
  reg reorder;
  reg [9:0] gap_permille;
  reg w_always;
  integer b_error_at;
  integer b_error_id;
  integer b_delay;

  // Exclusive monitor, one reservation by address
  reg excl_reserved;
  reg [39:0] excl_reserved_addr;
  reg wa_excl[0:SLOTS-1];
  reg wa_failed[0:SLOTS-1];
  reg rd_excl[0:SLOTS-1];
  reg [63:0] rng;
  integer dev_latency;
  reg write_stall;
  reg read_stall;
  reg b_hold;
  reg b_error_next;

  // Observations
  integer error_count;
  reg [8*128-1:0] error_text;
  integer device_pops;
  integer device_pops_at[0:`TB_DEV_BYTES/8-1];
  integer device_writes;
  integer device_reads;
  integer writes_done;
  integer reads_done;
  integer b_errors_sent;
  reg [39:0] dev_log_addr[0:LOG_DEPTH-1];
  reg [127:0] dev_log_data[0:LOG_DEPTH-1];
  reg [15:0] dev_log_strb[0:LOG_DEPTH-1];
  reg [`CPO_FID_W-1:0] dev_log_id[0:LOG_DEPTH-1];

  // Write transactions waiting for data
  reg [`CPO_FID_W-1:0] wa_id[0:SLOTS-1];
  reg [39:0] wa_addr[0:SLOTS-1];
  reg [7:0] wa_len[0:SLOTS-1];
  reg [2:0] wa_size[0:SLOTS-1];
  reg wa_dev[0:SLOTS-1];
  reg wa_error[0:SLOTS-1];
  integer wa_head;
  integer wa_tail;
  integer wa_beat;
  integer writes_accepted;

  // Write responses
  reg b_valid[0:SLOTS-1];
  reg [`CPO_FID_W-1:0] b_id[0:SLOTS-1];
  reg [1:0] b_resp[0:SLOTS-1];
  reg [63:0] b_time[0:SLOTS-1];
  integer b_count;
  integer b_first;
  integer b_next_seq;
  integer b_current;

  // Reads
  reg rd_valid[0:SLOTS-1];
  reg [`CPO_FID_W-1:0] rd_id[0:SLOTS-1];
  reg [39:0] rd_addr[0:SLOTS-1];
  reg [7:0] rd_len[0:SLOTS-1];
  reg [2:0] rd_size[0:SLOTS-1];
  reg rd_dev[0:SLOTS-1];
  reg [63:0] rd_time[0:SLOTS-1];
  integer rd_count;
  integer rd_first;
  integer rd_next_seq;
  integer rd_current;
  integer rd_beat;

  // Request stability checks
  reg aw_held;
  reg ar_held;
  reg w_held;
  reg [`CPO_FID_W+40+8+3-1:0] aw_last;
  reg [`CPO_FID_W+40+8+3-1:0] ar_last;
  reg [127+16+1:0] w_last;

  task automatic model_error(input [8*128-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] fabric%0d ERROR: %0s", cycle, port_index, text);
    end
  endtask

  function automatic [63:0] draw;
    begin
      rng = xorshift64(rng);
      draw = rng;
    end
  endfunction

  function automatic chance(input [9:0] permille);
    reg [63:0] value;
    begin
      value = draw();
      chance = (value % 1000) < permille;
    end
  endfunction

  function automatic [63:0] latency;
    reg [63:0] value;
    begin
      value = draw();
      latency = latency_min + (value % (latency_max - latency_min + 1));
    end
  endfunction

  function automatic is_device(input [39:0] addr);
    is_device = addr >= `TB_DEV_BASE && addr < `TB_DEV_BASE + `TB_DEV_BYTES;
  endfunction

  function automatic is_memory(input [39:0] addr);
    is_memory = addr >= `TB_MEM_BASE && addr < `TB_MEM_BASE + `TB_MEM_BYTES;
  endfunction

  function automatic [11:0] beat_index(input [39:0] addr);
    beat_index = addr[15:4];
  endfunction

  // Address of beat k of an incrementing burst
  function automatic [39:0] beat_addr(input [39:0] start, input [2:0] size, input integer beat);
    reg [39:0] aligned;
    begin
      aligned = start & ~((40'd1 << size) - 40'd1);
      beat_addr = (beat == 0) ? start : aligned + beat * (40'd1 << size);
    end
  endfunction

  // Fill memory from a seed, or with zeros
  task automatic fill(input [63:0] seed, input random_fill);
    integer index;
    reg [63:0] value;
    begin
      value = mix64(seed ^ (64'h5A5A_0000 + port_index));
      for (index = 0; index < `TB_MEM_BEATS; index = index + 1) begin
        value = xorshift64(value);
        mem[index] = random_fill ? {mix64(value), value} : 128'd0;
      end
    end
  endtask

  task automatic configure(input [63:0] seed, input [9:0] ready, input integer min_latency,
                           input integer max_latency, input reorder_ids, input [9:0] gaps);
    begin
      rng = mix64(seed ^ (64'hFAB0 + port_index));
      ready_permille = ready;
      latency_min = min_latency;
      latency_max = max_latency;
      reorder = reorder_ids;
      gap_permille = gaps;
    end
  endtask

  function automatic idle;
    idle = wa_head == wa_tail && b_count == 0 && rd_count == 0 && !s_axi_bvalid &&
        !s_axi_rvalid;
  endfunction

  // Pick among the due responses that are the oldest of their ID. Take the oldest of
  // them, or half the time when reordering a random one, so that no response starves.
  function automatic integer pick_b;
    integer index;
    integer count;
    integer chosen;
    reg [127:0] seen;
    reg [63:0] value;
    begin
      chosen = -1;
      count = 0;
      seen = 128'd0;
      value = draw();
      for (index = b_first; index < b_next_seq; index = index + 1)
        if (b_valid[index%SLOTS] && !seen[b_id[index%SLOTS]]) begin
          seen[b_id[index%SLOTS]] = 1'b1;
          if (b_time[index%SLOTS] <= cycle) begin
            count = count + 1;
            if (chosen < 0 || (reorder && !value[63] && (value % count) == 0)) chosen = index % SLOTS;
          end
        end
      if (b_hold) chosen = -1;
      pick_b = chosen;
    end
  endfunction

  function automatic integer pick_r;
    integer index;
    integer count;
    integer chosen;
    reg [127:0] seen;
    reg [63:0] value;
    begin
      chosen = -1;
      count = 0;
      seen = 128'd0;
      value = draw();
      for (index = rd_first; index < rd_next_seq; index = index + 1)
        if (rd_valid[index%SLOTS] && !seen[rd_id[index%SLOTS]]) begin
          seen[rd_id[index%SLOTS]] = 1'b1;
          if (rd_time[index%SLOTS] <= cycle) begin
            count = count + 1;
            if (chosen < 0 || (reorder && !value[63] && (value % count) == 0)) chosen = index % SLOTS;
          end
        end
      pick_r = chosen;
    end
  endfunction

  task automatic clear_traffic;
    integer index;
    begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        b_valid[index] = 1'b0;
        rd_valid[index] = 1'b0;
      end
      wa_head = 0;
      wa_tail = 0;
      wa_beat = 0;
      b_count = 0;
      rd_count = 0;
      b_first = b_next_seq;
      rd_first = rd_next_seq;
      b_current = -1;
      rd_current = -1;
      rd_beat = 0;
      aw_held = 1'b0;
      ar_held = 1'b0;
      w_held = 1'b0;
    end
  endtask

  initial begin : setup
    integer slot_index;
    error_count = 0;
    error_text = "";
    device_pops = 0;
    for (slot_index = 0; slot_index < `TB_DEV_BYTES / 8; slot_index = slot_index + 1)
      device_pops_at[slot_index] = 0;
    b_delay = -1;
    excl_reserved = 1'b0;
    excl_reserved_addr = 40'd0;
    device_writes = 0;
    writes_done = 0;
    reads_done = 0;
    writes_accepted = 0;
    b_errors_sent = 0;
    b_error_at = -1;
    b_error_id = 0;
    dev_latency = 0;
    write_stall = 1'b0;
    b_hold = 1'b0;
    read_stall = 1'b0;
    device_reads = 0;
    b_error_next = 1'b0;
    b_next_seq = 0;
    rd_next_seq = 0;
    w_always = 1'b0;
    configure(64'd1, 10'd800, 2, 20, 1'b1, 10'd100);
    fill(64'd0, 1'b0);
    clear_traffic();
    s_axi_awready = 1'b0;
    s_axi_wready = 1'b0;
    s_axi_arready = 1'b0;
    s_axi_bvalid = 1'b0;
    s_axi_rvalid = 1'b0;
  end

  always @(posedge clk) begin : step
    reg aw_fire;
    reg w_fire;
    reg ar_fire;
    reg [39:0] addr;
    integer slot;
    integer response;
    integer byte_index;
    reg [127:0] data;
    reg [63:0] value;

    if (!rst_n) begin
      clear_traffic();
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_rvalid <= 1'b0;
    end else begin
      aw_fire = s_axi_awvalid && s_axi_awready;
      w_fire = s_axi_wvalid && s_axi_wready;
      ar_fire = s_axi_arvalid && s_axi_arready;

      // Check that requests hold until taken
      if (aw_held && (!s_axi_awvalid ||
                      aw_last != {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize}))
        model_error("AW changed or dropped before AWREADY");
      if (ar_held && (!s_axi_arvalid ||
                      ar_last != {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize}))
        model_error("AR changed or dropped before ARREADY");
      if (w_held && (!s_axi_wvalid || w_last != {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
        model_error("W changed or dropped before WREADY");
      aw_held = s_axi_awvalid && !s_axi_awready;
      ar_held = s_axi_arvalid && !s_axi_arready;
      w_held = s_axi_wvalid && !s_axi_wready;
      aw_last = {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize};
      ar_last = {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize};
      w_last = {s_axi_wdata, s_axi_wstrb, s_axi_wlast};

      // Accept a write address
      if (aw_fire) begin
        slot = wa_tail % SLOTS;
        wa_id[slot] = s_axi_awid;
        wa_addr[slot] = s_axi_awaddr;
        wa_len[slot] = s_axi_awlen;
        wa_size[slot] = s_axi_awsize;
        wa_dev[slot] = is_device(s_axi_awaddr);
        wa_error[slot] = (b_error_at >= 0 && writes_accepted == b_error_at);
        wa_excl[slot] = s_axi_awlock && excl_reserved && excl_reserved_addr == s_axi_awaddr;
        wa_failed[slot] = s_axi_awlock && !wa_excl[slot];
        if (s_axi_awlock || (excl_reserved && excl_reserved_addr[39:6] == s_axi_awaddr[39:6]))
          excl_reserved = 1'b0;
        if (!is_device(s_axi_awaddr) && !is_memory(s_axi_awaddr))
          model_error("write outside the memory map");
        if (is_device(s_axi_awaddr) && (s_axi_awlen != 8'd0 || s_axi_awcache[1]))
          model_error("device write that is a burst or modifiable");
        if (s_axi_awburst != `CPO_BURST_INCR) model_error("write burst type other than INCR");
        writes_accepted = writes_accepted + 1;
        wa_tail = wa_tail + 1;
      end

      // Accept write data
      if (w_fire) begin
        if (wa_head == wa_tail) model_error("W beat with no write address");
        else begin
          slot = wa_head % SLOTS;
          addr = beat_addr(wa_addr[slot], wa_size[slot], wa_beat);
          if (s_axi_wlast != (wa_beat == wa_len[slot])) model_error("WLAST on the wrong beat");
          if (wa_dev[slot]) begin
            if (device_writes < LOG_DEPTH) begin
              dev_log_addr[device_writes] = addr;
              dev_log_data[device_writes] = s_axi_wdata;
              dev_log_strb[device_writes] = s_axi_wstrb;
              dev_log_id[device_writes] = wa_id[slot];
            end
            device_writes = device_writes + 1;
          end else if (is_memory(addr) && !wa_failed[slot]) begin
            data = mem[beat_index(addr)];
            for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
              if (s_axi_wstrb[byte_index]) data[byte_index*8+:8] = s_axi_wdata[byte_index*8+:8];
            mem[beat_index(addr)] = data;
          end
          if (wa_beat == wa_len[slot] || s_axi_wlast) begin
            response = b_next_seq % SLOTS;
            if (b_next_seq - b_first >= SLOTS) model_error("more write responses pending than slots");
            b_valid[response] = 1'b1;
            b_id[response] = wa_id[slot];
            b_resp[response] = wa_error[slot] ? `CPO_RESP_SLVERR :
                wa_excl[slot] ? `CPO_RESP_EXOKAY : `CPO_RESP_OKAY;
            b_time[response] = cycle + latency();
            if (b_delay >= 0) b_time[response] = cycle + b_delay;
            b_next_seq = b_next_seq + 1;
            b_count = b_count + 1;
            if (wa_error[slot]) b_errors_sent = b_errors_sent + 1;
            wa_head = wa_head + 1;
            wa_beat = 0;
            writes_done = writes_done + 1;
          end else wa_beat = wa_beat + 1;
        end
      end

      // Accept a read address
      if (ar_fire) begin
        slot = rd_next_seq % SLOTS;
        if (rd_next_seq - rd_first >= SLOTS) model_error("more reads pending than slots");
        rd_valid[slot] = 1'b1;
        rd_id[slot] = s_axi_arid;
        rd_addr[slot] = s_axi_araddr;
        rd_len[slot] = s_axi_arlen;
        rd_size[slot] = s_axi_arsize;
        rd_dev[slot] = is_device(s_axi_araddr);
        if (is_device(s_axi_araddr)) device_reads = device_reads + 1;
        rd_excl[slot] = s_axi_arlock;
        if (s_axi_arlock) begin
          excl_reserved = 1'b1;
          excl_reserved_addr = s_axi_araddr;
        end
        rd_time[slot] = cycle + latency() + (is_device(s_axi_araddr) ? dev_latency : 0);
        rd_next_seq = rd_next_seq + 1;
        rd_count = rd_count + 1;
        if (!is_device(s_axi_araddr) && !is_memory(s_axi_araddr))
          model_error("read outside the memory map");
        if (is_device(s_axi_araddr) && (s_axi_arlen != 8'd0 || s_axi_arcache[1]))
          model_error("device read that is a burst or modifiable");
        if (s_axi_arburst != `CPO_BURST_INCR) model_error("read burst type other than INCR");
      end

      // Retire a taken write response
      if (s_axi_bvalid && s_axi_bready) begin
        b_valid[b_current] = 1'b0;
        b_count = b_count - 1;
        b_current = -1;
        while (b_first < b_next_seq && !b_valid[b_first%SLOTS]) b_first = b_first + 1;
      end

      // Advance the read burst
      if (s_axi_rvalid && s_axi_rready) begin
        if (rd_beat == rd_len[rd_current]) begin
          rd_valid[rd_current] = 1'b0;
          rd_count = rd_count - 1;
          rd_current = -1;
          while (rd_first < rd_next_seq && !rd_valid[rd_first%SLOTS]) rd_first = rd_first + 1;
          rd_beat = 0;
          reads_done = reads_done + 1;
        end else rd_beat = rd_beat + 1;
      end

      // Present a write response
      if (!(s_axi_bvalid && !s_axi_bready)) begin
        b_current = pick_b();
        if (b_current >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_id[b_current];
          s_axi_bresp <= b_resp[b_current];

          // Turn the first response after a hold into an error, at a cycle the test chose
          if (b_error_next) begin
            s_axi_bresp <= `CPO_RESP_SLVERR;
            b_error_next = 1'b0;
            b_errors_sent = b_errors_sent + 1;
          end
        end else s_axi_bvalid <= 1'b0;
      end

      // Present a read beat
      if (!(s_axi_rvalid && !s_axi_rready)) begin
        if (rd_current < 0) rd_current = pick_r();
        if (rd_current >= 0 && !chance(gap_permille)) begin
          addr = beat_addr(rd_addr[rd_current], rd_size[rd_current], rd_beat);
          if (rd_dev[rd_current]) begin
            device_pops = device_pops + 1;
            device_pops_at[addr[11:3]] = device_pops_at[addr[11:3]] + 1;
            value = 64'hD000_0000_0000_0000 | {23'd0, port_index, 40'd0} | device_pops;
            data = {value, value};
          end else if (is_memory(addr)) data = mem[beat_index(addr)];
          else data = 128'd0;
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= rd_id[rd_current];
          s_axi_rdata <= data;
          s_axi_rresp <= rd_excl[rd_current] ? `CPO_RESP_EXOKAY : `CPO_RESP_OKAY;
          s_axi_rlast <= rd_beat == rd_len[rd_current];
        end else s_axi_rvalid <= 1'b0;
      end

      // Backpressure
      s_axi_awready <= chance(ready_permille) && !write_stall;
      s_axi_arready <= chance(ready_permille) && !read_stall;
      s_axi_wready <= chance(ready_permille) && (w_always || wa_head != wa_tail || aw_fire) &&
          !write_stall;
    end
  end

endmodule
