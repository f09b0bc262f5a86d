// Transaction-level reference model and scoreboard of one pair

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "tb_defs.svh"

module tb_ref (
    input wire clk,
    input wire rst_n,
    input wire [63:0] cycle,
    input wire pair_index,

    // Core ports, all four cores
    input wire [4*`CPO_ID_W-1:0] s_axi_awid,
    input wire [4*`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [4*`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [4*`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [4*`CPO_BURST_W-1:0] s_axi_awburst,
    input wire [3:0] s_axi_awlock,
    input wire [4*`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [4*`CPO_PROT_W-1:0] s_axi_awprot,
    input wire [3:0] s_axi_awvalid,
    input wire [3:0] s_axi_awready,
    input wire [4*`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [4*`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire [3:0] s_axi_wlast,
    input wire [3:0] s_axi_wvalid,
    input wire [3:0] s_axi_wready,
    input wire [4*`CPO_ID_W-1:0] s_axi_arid,
    input wire [4*`CPO_ADDR_W-1:0] s_axi_araddr,
    input wire [4*`CPO_LEN_W-1:0] s_axi_arlen,
    input wire [4*`CPO_SIZE_W-1:0] s_axi_arsize,
    input wire [4*`CPO_CACHE_W-1:0] s_axi_arcache,
    input wire [3:0] s_axi_arvalid,
    input wire [3:0] s_axi_arready,
    input wire [4*`CPO_ID_W-1:0] s_axi_rid,
    input wire [4*`CPO_DATA_W-1:0] s_axi_rdata,
    input wire [3:0] s_axi_rlast,
    input wire [3:0] s_axi_rvalid,
    input wire [3:0] s_axi_rready,
    input wire [4*`CPO_RET_SLOTS-1:0] core_ret_valid,
    input wire [4*`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] core_ret_insn,
    input wire [3:0] core_drain_req,
    input wire [3:0] core_flush_req,
    input wire [3:0] core_st_valid,
    input wire [3:0] core_st_ready,
    input wire [3:0] core_st_write,
    input wire [4*`CPO_ST_ADDR_W-1:0] core_st_addr,
    input wire [4*`CPO_ST_DATA_W-1:0] core_st_wdata,
    input wire [3:0] core_st_rvalid,
    input wire [4*`CPO_ST_DATA_W-1:0] core_st_rdata,

    // This pair's fabric port
    input wire [`CPO_FID_W-1:0] m_axi_awid,
    input wire [`CPO_ADDR_W-1:0] m_axi_awaddr,
    input wire [`CPO_LEN_W-1:0] m_axi_awlen,
    input wire [`CPO_SIZE_W-1:0] m_axi_awsize,
    input wire [`CPO_BURST_W-1:0] m_axi_awburst,
    input wire m_axi_awlock,
    input wire [`CPO_CACHE_W-1:0] m_axi_awcache,
    input wire [`CPO_PROT_W-1:0] m_axi_awprot,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [`CPO_DATA_W-1:0] m_axi_wdata,
    input wire [`CPO_STRB_W-1:0] m_axi_wstrb,
    input wire m_axi_wlast,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`CPO_FID_W-1:0] m_axi_arid,
    input wire m_axi_arvalid,
    input wire m_axi_arready
);

  `include "tb_func.svh"

  // Keep one compiled copy of the model for all its instances
  /* verilator no_inline_module */

  localparam EXPECT = 1024;
  localparam LINES = 1024;
  localparam AQ = 128;

  // Predicted memory of committed and split writes, and the view with the open epoch
  reg [127:0] rmem[0:`TB_MEM_BEATS-1];
  reg [127:0] vmem[0:`TB_MEM_BEATS-1];
  reg [15:0] loose[0:`TB_MEM_BEATS-1];

  // Settings the tests keep here
  integer image_words;
  reg check_reads;

  // Read IDs whose data a test checks itself, because the gate may refuse those reads
  reg [63:0] unchecked_ids;

  // Observations
  integer error_count;
  reg [8*128-1:0] error_text;
  integer split_writes;
  integer gated_lines;
  integer fabric_writes;
  integer commits;
  integer discards;
  integer reads_checked;
  integer pending_dld;
  integer epoch_read_errors;
  integer committed_dld;
  integer discarded_dld;
  integer committed_dld_role[0:1];
  integer tentative_dld;
  integer device_values_seen;
  integer device_reads_across;
  integer primary_releases;
  reg [63:0] last_device_value[0:1];
  reg [63:0] committed_device_value;
  reg [63:0] tentative_device_value;
  reg [1:0] control_wt;

  // Pass-through writes expected on the fabric, matched per ID in order
  reg [`CPO_FID_W-1:0] ex_id[0:EXPECT-1];
  reg [39:0] ex_addr[0:EXPECT-1];
  reg [7:0] ex_len[0:EXPECT-1];
  reg [2:0] ex_size[0:EXPECT-1];
  reg [3:0] ex_cache[0:EXPECT-1];
  reg [2:0] ex_prot[0:EXPECT-1];
  reg ex_lock[0:EXPECT-1];
  reg [127:0] ex_data[0:EXPECT*4-1];
  reg [15:0] ex_strb[0:EXPECT*4-1];
  reg ex_used[0:EXPECT-1];
  integer ex_head;
  integer ex_tail;
  reg [127:0] build_data[0:7];
  reg [15:0] build_strb[0:7];

  // Gated lines in allocation order
  reg [33:0] ln_line[0:LINES-1];
  reg [3:0] ln_cache[0:LINES-1];
  reg [2:0] ln_prot[0:LINES-1];
  reg ln_dev[0:LINES-1];
  reg [511:0] ln_data[0:LINES-1];
  reg [63:0] ln_mask[0:LINES-1];
  reg [`CPO_ID_W-1:0] ln_dev_id[0:LINES-1];
  reg [39:0] ln_dev_addr[0:LINES-1];
  reg [2:0] ln_dev_size[0:LINES-1];
  reg [127:0] ln_dev_wdata[0:LINES-1];
  reg [15:0] ln_dev_wstrb[0:LINES-1];
  integer ln_head;
  integer ln_commit;
  integer ln_tent;
  integer ln_tail;
  reg tentative;

  // Core-side write assembly, per core of the pair
  reg [`CPO_ID_W-1:0] caw_id[0:2*AQ-1];
  reg [39:0] caw_addr[0:2*AQ-1];
  reg [7:0] caw_len[0:2*AQ-1];
  reg [2:0] caw_size[0:2*AQ-1];
  reg [3:0] caw_cache[0:2*AQ-1];
  reg [2:0] caw_prot[0:2*AQ-1];
  reg caw_lock[0:2*AQ-1];
  integer caw_head[0:1];
  integer caw_tail[0:1];
  reg [127:0] cw_data[0:2*AQ-1];
  reg [15:0] cw_strb[0:2*AQ-1];
  reg cw_last[0:2*AQ-1];
  integer cw_head[0:1];
  integer cw_tail[0:1];
  integer cw_beat[0:1];

  // Fabric write assembly
  reg [`CPO_FID_W-1:0] faw_id[0:AQ-1];
  reg [39:0] faw_addr[0:AQ-1];
  reg [7:0] faw_len[0:AQ-1];
  reg [2:0] faw_size[0:AQ-1];
  reg [1:0] faw_burst[0:AQ-1];
  reg [3:0] faw_cache[0:AQ-1];
  reg [2:0] faw_prot[0:AQ-1];
  reg faw_lock[0:AQ-1];
  integer faw_head;
  integer faw_tail;
  reg [127:0] fw_data[0:3];
  reg [15:0] fw_strb[0:3];
  integer fw_beat;

  // Outstanding reads at the core ports
  reg rq_valid[0:2*AQ-1];
  reg [`CPO_ID_W-1:0] rq_id[0:2*AQ-1];
  reg [7:0] rq_len[0:2*AQ-1];
  reg [7:0] rq_beat[0:2*AQ-1];
  reg rq_skip[0:2*AQ-1];
  reg rq_dev[0:2*AQ-1];
  integer rq_release[0:2*AQ-1];
  integer rq_seq[0:2*AQ-1];
  reg [127:0] rq_data[0:2*AQ*4-1];
  reg [127:0] rq_lanes[0:2*AQ*4-1];
  integer read_seq;

  // State reads of both cores, paired for the checkpoint compare
  reg [9:0] st_req_addr[0:2*AQ-1];
  integer st_req_head[0:1];
  integer st_req_tail[0:1];
  reg [9:0] st_rsp_addr[0:2*AQ-1];
  reg [63:0] st_rsp_data[0:2*AQ-1];
  integer st_rsp_head[0:1];
  integer st_rsp_tail[0:1];
  integer compare_count;
  reg compare_ok;

  reg [1:0] drain_req_last;
  reg in_reset;
  reg [1:0] flush_req_last;

  task automatic ref_error(input [8*128-1:0] text);
    begin
      if (error_count == 0) error_text = text;
      error_count = error_count + 1;
      $display("[%0d] ref%0d ERROR: %0s", cycle, pair_index, text);
    end
  endtask

  function automatic is_memory(input [39:0] addr);
    is_memory = addr >= `TB_MEM_BASE && addr < `TB_MEM_BASE + `TB_MEM_BYTES;
  endfunction

  function automatic [11:0] beat_index(input [39:0] addr);
    beat_index = addr[15:4];
  endfunction

  function automatic [39:0] beat_addr(input [39:0] start, input [2:0] size, input integer beat);
    reg [39:0] aligned;
    begin
      aligned = start & ~((40'd1 << size) - 40'd1);
      beat_addr = (beat == 0) ? start : aligned + beat * (40'd1 << size);
    end
  endfunction

  // Write strobed bytes into a 16-byte block of a memory image
  task automatic apply_rmem(input [39:0] addr, input [127:0] data, input [15:0] strb);
    integer byte_index;
    reg [11:0] index;
    begin
      if (is_memory(addr)) begin
        index = beat_index(addr);
        for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
          if (strb[byte_index]) begin
            rmem[index][byte_index*8+:8] = data[byte_index*8+:8];
            loose[index][byte_index] = 1'b0;
          end
      end
    end
  endtask

  task automatic apply_vmem(input [39:0] addr, input [127:0] data, input [15:0] strb);
    integer byte_index;
    reg [11:0] index;
    begin
      if (is_memory(addr)) begin
        index = beat_index(addr);
        for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
          if (strb[byte_index]) vmem[index][byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
  endtask

  task automatic fill(input [63:0] seed, input random_fill);
    integer index;
    reg [63:0] value;
    begin
      value = mix64(seed ^ (64'h5A5A_0000 + pair_index));
      for (index = 0; index < `TB_MEM_BEATS; index = index + 1) begin
        value = xorshift64(value);
        rmem[index] = random_fill ? {mix64(value), value} : 128'd0;
        vmem[index] = rmem[index];
        loose[index] = 16'd0;
      end
    end
  endtask

  // A beat from the primary enters the open epoch
  task automatic gate_intake(input integer aw, input [39:0] addr, input [127:0] data,
                             input [15:0] strb);
    integer young;
    reg dev;
    integer byte_index;
    reg [5:0] offset;
    begin
      dev = !caw_cache[aw][`CPO_CACHE_MODIFIABLE];
      young = ln_tail - 1;
      if (!(ln_tail > ln_commit && !dev && !ln_dev[young%LINES] &&
            ln_line[young%LINES] == addr[39:6] && ln_cache[young%LINES] == caw_cache[aw] &&
            ln_prot[young%LINES] == caw_prot[aw])) begin
        if (ln_tail - ln_head >= LINES) ref_error("reference line list overflow");
        young = ln_tail;
        ln_tail = ln_tail + 1;
        ln_line[young%LINES] = addr[39:6];
        ln_cache[young%LINES] = caw_cache[aw];
        ln_prot[young%LINES] = caw_prot[aw];
        ln_dev[young%LINES] = dev;
        ln_data[young%LINES] = 512'd0;
        ln_mask[young%LINES] = 64'd0;
        ln_dev_id[young%LINES] = caw_id[aw];
        ln_dev_addr[young%LINES] = caw_addr[aw];
        ln_dev_size[young%LINES] = caw_size[aw];
        ln_dev_wdata[young%LINES] = data;
        ln_dev_wstrb[young%LINES] = strb;
        gated_lines = gated_lines + 1;
      end
      for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
        if (strb[byte_index]) begin
          offset = {addr[5:4], byte_index[3:0]};
          ln_data[young%LINES][offset*8+:8] = data[byte_index*8+:8];
          ln_mask[young%LINES][offset] = 1'b1;
        end
      if (!dev) apply_vmem(addr, data, strb);
    end
  endtask

  // One W beat at a core port, with its address known
  task automatic core_beat(input integer role, input integer aw, input integer beat,
                           input [127:0] data, input [15:0] strb, input last);
    reg [39:0] addr;
    integer slot;
    integer beat_index;
    begin
      addr = beat_addr(caw_addr[aw], caw_size[aw], beat);
      if (role == 1 && control_wt[1]) begin
        // sunk in lock mode
      end else if (role == 0 && control_wt[0]) gate_intake(aw, addr, data, strb);
      else begin
        if (beat < 4) begin
          build_data[role*4+beat] = data;
          build_strb[role*4+beat] = strb;
        end

        // Apply the burst once its last beat is in, so that a reset never leaves half of it
        if (last) begin
          if (caw_cache[aw][`CPO_CACHE_MODIFIABLE])
            for (beat_index = 0; beat_index <= beat && beat_index < 4; beat_index = beat_index + 1)
            begin
              apply_rmem(beat_addr(caw_addr[aw], caw_size[aw], beat_index),
                         build_data[role*4+beat_index], build_strb[role*4+beat_index]);
              apply_vmem(beat_addr(caw_addr[aw], caw_size[aw], beat_index),
                         build_data[role*4+beat_index], build_strb[role*4+beat_index]);
            end
          if (ex_tail - ex_head >= EXPECT) ref_error("reference write list overflow");
          slot = ex_tail % EXPECT;
          ex_id[slot] = {role[0], caw_id[aw]};
          ex_addr[slot] = caw_addr[aw];
          ex_len[slot] = caw_len[aw];
          ex_size[slot] = caw_size[aw];
          ex_cache[slot] = caw_cache[aw];
          ex_prot[slot] = caw_prot[aw];
          ex_lock[slot] = caw_lock[aw];
          ex_used[slot] = 1'b0;
          for (beat_index = 0; beat_index < 4; beat_index = beat_index + 1) begin
            ex_data[slot*4+beat_index] = build_data[role*4+beat_index];
            ex_strb[slot*4+beat_index] = build_strb[role*4+beat_index];
          end
          ex_tail = ex_tail + 1;
          split_writes = split_writes + 1;
        end
      end
    end
  endtask

  // Pair core W beats with their addresses
  task automatic core_writes(input integer role);
    integer aw;
    integer beat;
    begin
      while (caw_head[role] != caw_tail[role] && cw_head[role] != cw_tail[role]) begin
        aw = role * AQ + caw_head[role] % AQ;
        beat = role * AQ + cw_head[role] % AQ;
        if (cw_last[beat] != (cw_beat[role] == caw_len[aw]))
          ref_error("core WLAST disagrees with AWLEN");
        core_beat(role, aw, cw_beat[role], cw_data[beat], cw_strb[beat], cw_last[beat]);
        cw_head[role] = cw_head[role] + 1;
        if (cw_last[beat]) begin
          caw_head[role] = caw_head[role] + 1;
          cw_beat[role] = 0;
        end else cw_beat[role] = cw_beat[role] + 1;
      end
    end
  endtask

  // Compare a whole fabric write with the prediction
  task automatic fabric_write;
    integer aw;
    integer slot;
    integer beat;
    integer first;
    integer last;
    integer found;
    integer line_slot;
    integer limit;
    reg bad;
    begin
      aw = faw_head % AQ;
      bad = 1'b0;
      fabric_writes = fabric_writes + 1;
      limit = tentative ? ln_tent : ln_commit;
      if (ln_head < limit) begin
        line_slot = ln_head % LINES;
        if (ln_dev[line_slot]) begin
          if (faw_id[aw] != {1'b0, ln_dev_id[line_slot]} || faw_addr[aw] != ln_dev_addr[line_slot] ||
              faw_len[aw] != 8'd0 || faw_size[aw] != ln_dev_size[line_slot] ||
              fw_strb[0] != ln_dev_wstrb[line_slot] ||
              (fw_data[0] & strb_bits(fw_strb[0])) !=
              (ln_dev_wdata[line_slot] & strb_bits(fw_strb[0])))
            bad = 1'b1;
        end else begin
          first = -1;
          last = -1;
          for (beat = 0; beat < 4; beat = beat + 1)
            if (ln_mask[line_slot][beat*16+:16] != 16'd0) begin
              if (first < 0) first = beat;
              last = beat;
            end
          if (faw_id[aw] != 7'd0 || faw_addr[aw] != {ln_line[line_slot], first[1:0], 4'd0} ||
              faw_len[aw] != last - first || faw_size[aw] != 3'd4 ||
              faw_burst[aw] != `CPO_BURST_INCR || faw_lock[aw] ||
              faw_cache[aw] != ln_cache[line_slot] || faw_prot[aw] != ln_prot[line_slot])
            bad = 1'b1;
          else
            for (beat = first; beat <= last; beat = beat + 1)
              if (fw_strb[beat-first] != ln_mask[line_slot][beat*16+:16] ||
                  (fw_data[beat-first] & strb_bits(fw_strb[beat-first])) !=
                  (ln_data[line_slot][beat*128+:128] & strb_bits(fw_strb[beat-first])))
                bad = 1'b1;
        end
        if (bad) begin
          $display("[%0d] ref%0d fabric AW id %h addr %h len %0d, expected line %h dev %0d",
                   cycle, pair_index, faw_id[aw], faw_addr[aw], faw_len[aw],
                   {ln_line[line_slot], 6'd0}, ln_dev[line_slot]);
          ref_error("gated line left the gate different from its prediction");
        end
        ln_head = ln_head + 1;
      end else if (ln_head < ln_tail) begin
        $display("[%0d] ref%0d fabric AW id %h addr %h while line %h is uncommitted", cycle, pair_index,
                 faw_id[aw], faw_addr[aw], {ln_line[ln_head%LINES], 6'd0});
        ref_error("a write of an uncommitted epoch reached the fabric");
        ln_head = ln_head + 1;
      end else begin
        found = -1;
        for (slot = ex_head; slot < ex_tail && found < 0; slot = slot + 1)
          if (!ex_used[slot%EXPECT] && ex_id[slot%EXPECT] == faw_id[aw]) found = slot % EXPECT;
        if (found < 0) begin
          $display("[%0d] ref%0d fabric AW id %h addr %h len %0d matches no core write", cycle, pair_index,
                   faw_id[aw], faw_addr[aw], faw_len[aw]);
          ref_error("fabric write that no core issued");
        end else begin
          if (faw_addr[aw] != ex_addr[found] || faw_len[aw] != ex_len[found] ||
              faw_size[aw] != ex_size[found] || faw_cache[aw] != ex_cache[found] ||
              faw_prot[aw] != ex_prot[found] || faw_lock[aw] != ex_lock[found])
            bad = 1'b1;
          for (beat = 0; beat <= faw_len[aw] && beat < 4; beat = beat + 1)
            if (fw_strb[beat] != ex_strb[found*4+beat] ||
                (fw_data[beat] & strb_bits(fw_strb[beat])) !=
                (ex_data[found*4+beat] & strb_bits(fw_strb[beat])))
              bad = 1'b1;
          if (bad) begin
            $display("[%0d] ref%0d fabric AW id %h addr %h, expected addr %h", cycle, pair_index,
                     faw_id[aw], faw_addr[aw], ex_addr[found]);
            ref_error("pass-through write changed on its way or out of order within its ID");
          end
          ex_used[found] = 1'b1;
          while (ex_head < ex_tail && ex_used[ex_head%EXPECT]) ex_head = ex_head + 1;
        end
      end
      faw_head = faw_head + 1;
    end
  endtask

  // Commit the tentatively committed epoch
  task automatic commit_epoch;
    integer line;
    integer beat;
    reg [63:0] mask;
    begin
      for (line = ln_commit; line < ln_tent; line = line + 1)
        if (!ln_dev[line%LINES]) begin
          mask = ln_mask[line%LINES];
          for (beat = 0; beat < 4; beat = beat + 1)
            apply_rmem({ln_line[line%LINES], beat[1:0], 4'd0}, ln_data[line%LINES][beat*128+:128],
                       mask[beat*16+:16]);
        end
      if (epoch_read_errors != 0)
        ref_error("a committed epoch read data other than the youngest written bytes");
      ln_commit = ln_tent;
      committed_dld = committed_dld + tentative_dld;
      committed_dld_role[0] = committed_dld_role[0] + tentative_dld;
      pending_dld = pending_dld - tentative_dld;

      // Raise the floor for replayed device values only at the release, because a comparator
      // flag in the last cycles of a matching compare still rolls the epoch back.
      committed_device_value = tentative_device_value;
      tentative = 1'b0;
      commits = commits + 1;
    end
  endtask

  // Drop the open epoch
  task automatic discard_epoch;
    integer line;
    integer beat;
    integer slot;
    reg [11:0] index;
    begin
      if (ln_head > ln_commit) ref_error("a line of a discarded epoch had already left the gate");
      for (line = ln_commit; line < ln_tail; line = line + 1)
        if (!ln_dev[line%LINES])
          for (beat = 0; beat < 4; beat = beat + 1) begin
            index = beat_index({ln_line[line%LINES], beat[1:0], 4'd0});
            if (is_memory({ln_line[line%LINES], beat[1:0], 4'd0})) vmem[index] = rmem[index];
          end
      ln_tail = ln_commit;
      if (ln_head > ln_tail) ln_head = ln_tail;
      for (slot = 0; slot < AQ; slot = slot + 1) if (rq_valid[slot]) rq_skip[slot] = 1'b1;
      tentative = 1'b0;
      discarded_dld = discarded_dld + pending_dld;
      pending_dld = 0;
      epoch_read_errors = 0;
      last_device_value[0] = committed_device_value;
      discards = discards + 1;
    end
  endtask

  // A reset loses the gate and every transfer in flight
  task automatic lose_in_flight;
    integer role;
    integer slot;
    integer line;
    integer beat;
    integer index;
    reg [39:0] addr;
    begin
      if (tentative)
        for (line = ln_commit; line < ln_head && line < ln_tent; line = line + 1)
          if (!ln_dev[line%LINES])
            for (beat = 0; beat < 4; beat = beat + 1)
              apply_rmem({ln_line[line%LINES], beat[1:0], 4'd0},
                         ln_data[line%LINES][beat*128+:128], ln_mask[line%LINES][beat*16+:16]);
      for (slot = ex_head; slot < ex_tail; slot = slot + 1)
        if (!ex_used[slot%EXPECT])
          for (beat = 0; beat <= ex_len[slot%EXPECT] && beat < 4; beat = beat + 1) begin
            addr = beat_addr(ex_addr[slot%EXPECT], ex_size[slot%EXPECT], beat);
            if (is_memory(addr))
              loose[beat_index(addr)] = loose[beat_index(addr)] | ex_strb[(slot%EXPECT)*4+beat];
          end
      for (line = ln_head; line < ln_commit; line = line + 1)
        if (!ln_dev[line%LINES])
          for (beat = 0; beat < 4; beat = beat + 1) begin
            addr = {ln_line[line%LINES], beat[1:0], 4'd0};
            if (is_memory(addr))
              loose[beat_index(addr)] = loose[beat_index(addr)] | ln_mask[line%LINES][beat*16+:16];
          end
      for (role = 0; role < 2; role = role + 1)
        for (slot = caw_head[role]; slot < caw_tail[role]; slot = slot + 1)
          for (beat = 0; beat <= caw_len[role*AQ+slot%AQ] && beat < 4; beat = beat + 1) begin
            addr = beat_addr(caw_addr[role*AQ+slot%AQ], caw_size[role*AQ+slot%AQ], beat);
            if (is_memory(addr)) loose[beat_index(addr)] = 16'hFFFF;
          end
      for (slot = faw_head; slot < faw_tail; slot = slot + 1)
        for (beat = 0; beat <= faw_len[slot%AQ] && beat < 4; beat = beat + 1) begin
          addr = beat_addr(faw_addr[slot%AQ], faw_size[slot%AQ], beat);
          if (is_memory(addr)) loose[beat_index(addr)] = 16'hFFFF;
        end
      for (index = 0; index < `TB_MEM_BEATS; index = index + 1) vmem[index] = rmem[index];
      clear_state();
    end
  endtask

  task automatic clear_state;
    integer index;
    begin
      ex_head = 0;
      ex_tail = 0;
      ln_head = 0;
      ln_commit = 0;
      ln_tent = 0;
      ln_tail = 0;
      tentative = 1'b0;
      faw_head = 0;
      faw_tail = 0;
      fw_beat = 0;
      for (index = 0; index < 2; index = index + 1) begin
        caw_head[index] = 0;
        caw_tail[index] = 0;
        cw_head[index] = 0;
        cw_tail[index] = 0;
        cw_beat[index] = 0;
        st_req_head[index] = 0;
        st_req_tail[index] = 0;
        st_rsp_head[index] = 0;
        st_rsp_tail[index] = 0;
        last_device_value[index] = 64'd0;
      end
      committed_device_value = 64'd0;
      tentative_device_value = 64'd0;
      for (index = 0; index < 2 * AQ; index = index + 1) rq_valid[index] = 1'b0;
      compare_count = 0;
      compare_ok = 1'b0;
      control_wt = 2'b00;
      drain_req_last = 2'b00;
      flush_req_last = 2'b00;
      pending_dld = 0;
      tentative_dld = 0;
      epoch_read_errors = 0;
    end
  endtask

  // Predict a read when its address is taken
  task automatic take_ar(input integer role, input integer core);
    integer slot;
    integer found;
    integer beat;
    reg [39:0] addr;
    reg [39:0] start;
    reg [2:0] size;
    reg [7:0] len;
    reg [15:0] lanes;
    begin
      found = -1;
      for (slot = 0; slot < AQ; slot = slot + 1)
        if (!rq_valid[role*AQ+slot] && found < 0) found = role * AQ + slot;
      if (found < 0) ref_error("reference read list overflow");
      else begin
        start = s_axi_araddr[core*40+:40];
        size = s_axi_arsize[core*3+:3];
        len = s_axi_arlen[core*8+:8];
        rq_valid[found] = 1'b1;
        rq_id[found] = s_axi_arid[core*6+:6];
        rq_len[found] = len;
        rq_beat[found] = 8'd0;
        rq_dev[found] = !s_axi_arcache[core*4+`CPO_CACHE_MODIFIABLE];
        rq_release[found] = primary_releases;
        rq_skip[found] = !check_reads || control_wt[role] && role == 1;
        if (unchecked_ids[rq_id[found]]) rq_skip[found] = 1'b1;
        rq_seq[found] = read_seq;
        read_seq = read_seq + 1;
        for (beat = 0; beat < 4; beat = beat + 1) begin
          addr = beat_addr(start, size, beat);
          lanes = (size == 3'd4) ? 16'hFFFF : lane_mask(addr, size);
          if (is_memory(addr)) begin
            rq_data[found*4+beat] = vmem[beat_index(addr)];
            rq_lanes[found*4+beat] = strb_bits(lanes & ~loose[beat_index(addr)]);
          end else begin
            rq_data[found*4+beat] = 128'd0;
            rq_lanes[found*4+beat] = 128'd0;
          end
        end
      end
    end
  endtask

  // Check a read beat at a core port
  task automatic take_r(input integer role, input integer core);
    integer slot;
    integer oldest;
    reg [127:0] data;
    reg [63:0] value;
    integer beat;
    begin
      oldest = -1;
      for (slot = role * AQ; slot < role * AQ + AQ; slot = slot + 1)
        if (rq_valid[slot] && rq_id[slot] == s_axi_rid[core*6+:6] &&
            (oldest < 0 || rq_seq[slot] < rq_seq[oldest]))
          oldest = slot;
      if (oldest < 0) begin
        if (!(role == 1 && control_wt[1])) ref_error("R beat at a core with no read of its ID");
      end
      else begin
        data = s_axi_rdata[core*128+:128];
        beat = rq_beat[oldest];
        if (rq_dev[oldest]) begin
          value = data[63:0] | data[127:64];
          if (role == 0 && control_wt[0] && rq_release[oldest] != primary_releases)
            device_reads_across = device_reads_across + 1;
          if (!rq_skip[oldest] && value != 64'd0) begin
            if (value < last_device_value[role] ||
                (value == last_device_value[role] && !control_wt[role]))
              ref_error("device read values out of order at a core");
            last_device_value[role] = value;
            device_values_seen = device_values_seen + 1;
          end
        end else if (!rq_skip[oldest] && beat < 4) begin
          if ((data & rq_lanes[oldest*4+beat]) !=
              (rq_data[oldest*4+beat] & rq_lanes[oldest*4+beat])) begin
            $display("[%0d] ref%0d core%0d read id %h beat %0d: %h expected %h", cycle, pair_index,
                     core, rq_id[oldest], beat, data & rq_lanes[oldest*4+beat],
                     rq_data[oldest*4+beat] & rq_lanes[oldest*4+beat]);
            if (role == 0 && control_wt[0]) epoch_read_errors = epoch_read_errors + 1;
            else ref_error("read data differ from the youngest written bytes");
          end
          reads_checked = reads_checked + 1;
        end
        if (!rq_skip[oldest] && s_axi_rlast[core] != (rq_beat[oldest] == rq_len[oldest]))
          ref_error("RLAST at a core on the wrong beat");
        if (rq_beat[oldest] == rq_len[oldest]) rq_valid[oldest] = 1'b0;
        else rq_beat[oldest] = rq_beat[oldest] + 8'd1;
      end
    end
  endtask

  // Compare paired state reads of the two cores
  task automatic pair_state_reads;
    integer primary_slot;
    integer checker_slot;
    begin
      while (st_rsp_head[0] != st_rsp_tail[0] && st_rsp_head[1] != st_rsp_tail[1]) begin
        primary_slot = st_rsp_head[0] % AQ;
        checker_slot = AQ + st_rsp_head[1] % AQ;
        if (st_rsp_addr[primary_slot] == 10'd0) begin
          compare_count = 0;
          compare_ok = 1'b1;
        end
        if (st_rsp_addr[primary_slot] != st_rsp_addr[checker_slot] ||
            st_rsp_addr[primary_slot] != compare_count ||
            st_rsp_data[primary_slot] != st_rsp_data[checker_slot])
          compare_ok = 1'b0;
        compare_count = compare_count + 1;
        if (compare_ok && compare_count == image_words && control_wt[0]) begin
          tentative = 1'b1;
          ln_tent = ln_tail;
          tentative_dld = pending_dld;
          tentative_device_value = last_device_value[0];
        end
        st_rsp_head[0] = st_rsp_head[0] + 1;
        st_rsp_head[1] = st_rsp_head[1] + 1;
      end
    end
  endtask

  initial begin
    error_count = 0;
    error_text = "";
    split_writes = 0;
    gated_lines = 0;
    fabric_writes = 0;
    commits = 0;
    discards = 0;
    reads_checked = 0;
    committed_dld = 0;
    discarded_dld = 0;
    committed_dld_role[0] = 0;
    committed_dld_role[1] = 0;
    device_values_seen = 0;
    device_reads_across = 0;
    primary_releases = 0;
    read_seq = 0;
    image_words = 512;
    check_reads = 1'b1;
    unchecked_ids = 64'd0;
    in_reset = 1'b0;
    fill(64'd0, 1'b0);
    clear_state();
  end

  always @(posedge clk) begin : step
    integer role;
    integer core;
    integer slot;
    integer beat;
    reg [3:0] kind;

    if (!rst_n) begin
      if (!in_reset) lose_in_flight();
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      for (role = 0; role < 2; role = role + 1) begin
        core = pair_index * 2 + role;

        // Follow the control word through the state port
        if (core_st_valid[core] && core_st_ready[core]) begin
          if (core_st_write[core]) begin
            if (core_st_addr[core*10+:10] == `CPO_ST_CTRL_WORD) begin
              if (role == 1 && control_wt[1] && !core_st_wdata[core*64+`CPO_CTRL_WRITE_THROUGH])
                for (slot = AQ; slot < 2 * AQ; slot = slot + 1) rq_valid[slot] = 1'b0;
              control_wt[role] = core_st_wdata[core*64+`CPO_CTRL_WRITE_THROUGH];
            end
            else if (role == 0 && core_st_addr[core*10+:10] < 10'd512 &&
                     (ln_tail > ln_commit || tentative || pending_dld != 0))
              discard_epoch();
          end else begin
            st_req_addr[role*AQ+st_req_tail[role]%AQ] = core_st_addr[core*10+:10];
            st_req_tail[role] = st_req_tail[role] + 1;
          end
        end
        if (core_st_rvalid[core]) begin
          if (st_req_head[role] == st_req_tail[role]) ref_error("state read response without a request");
          else begin
            slot = role * AQ + st_rsp_tail[role] % AQ;
            st_rsp_addr[slot] = st_req_addr[role*AQ+st_req_head[role]%AQ];
            st_rsp_data[slot] = core_st_rdata[core*64+:64];
            st_rsp_tail[role] = st_rsp_tail[role] + 1;
            st_req_head[role] = st_req_head[role] + 1;
          end
        end

        // Collect write addresses and data
        if (s_axi_awvalid[core] && s_axi_awready[core]) begin
          slot = role * AQ + caw_tail[role] % AQ;
          caw_id[slot] = s_axi_awid[core*6+:6];
          caw_addr[slot] = s_axi_awaddr[core*40+:40];
          caw_len[slot] = s_axi_awlen[core*8+:8];
          caw_size[slot] = s_axi_awsize[core*3+:3];
          caw_cache[slot] = s_axi_awcache[core*4+:4];
          caw_prot[slot] = s_axi_awprot[core*3+:3];
          caw_lock[slot] = s_axi_awlock[core];
          caw_tail[role] = caw_tail[role] + 1;
          if (s_axi_awburst[core*2+:2] != `CPO_BURST_INCR) ref_error("core issued a non-INCR write");
        end
        if (s_axi_wvalid[core] && s_axi_wready[core]) begin
          slot = role * AQ + cw_tail[role] % AQ;
          cw_data[slot] = s_axi_wdata[core*128+:128];
          cw_strb[slot] = s_axi_wstrb[core*16+:16];
          cw_last[slot] = s_axi_wlast[core];
          cw_tail[role] = cw_tail[role] + 1;
        end
        core_writes(role);

        // Predict and check reads
        if (s_axi_rvalid[core] && s_axi_rready[core]) take_r(role, core);
        if (s_axi_arvalid[core] && s_axi_arready[core]) take_ar(role, core);

        // Count retired device loads
        for (slot = 0; slot < `CPO_RET_SLOTS; slot = slot + 1)
          if (core_ret_valid[core*6+slot]) begin
            kind = core_ret_insn[(core*6+slot)*32+4+:4];
            if (kind == `TB_K_DLD) begin
              if (!control_wt[role]) begin
                committed_dld = committed_dld + 1;
                committed_dld_role[role] = committed_dld_role[role] + 1;
              end
              else if (role == 0) pending_dld = pending_dld + 1;
            end
          end
      end

      // Compare the states read in a checkpoint
      pair_state_reads();

      // A rollback flush discards the open epoch
      if (core_flush_req[pair_index*2] && !flush_req_last[0] &&
          (control_wt[0] || ln_tail > ln_commit || tentative))
        discard_epoch();

      // Release after a matching compare commits the epoch
      if (!core_drain_req[pair_index*2] && drain_req_last[0]) begin
        primary_releases = primary_releases + 1;
        if (tentative) commit_epoch();
      end
      if (core_drain_req[pair_index*2] && !drain_req_last[0]) begin
        st_rsp_head[0] = st_rsp_tail[0];
        st_rsp_head[1] = st_rsp_tail[1];
      end
      drain_req_last = {core_drain_req[pair_index*2+1], core_drain_req[pair_index*2]};
      flush_req_last = {core_flush_req[pair_index*2+1], core_flush_req[pair_index*2]};

      // Collect fabric writes
      if (m_axi_awvalid && m_axi_awready) begin
        slot = faw_tail % AQ;
        faw_id[slot] = m_axi_awid;
        faw_addr[slot] = m_axi_awaddr;
        faw_len[slot] = m_axi_awlen;
        faw_size[slot] = m_axi_awsize;
        faw_burst[slot] = m_axi_awburst;
        faw_cache[slot] = m_axi_awcache;
        faw_prot[slot] = m_axi_awprot;
        faw_lock[slot] = m_axi_awlock;
        faw_tail = faw_tail + 1;
        if (m_axi_awid[6] && control_wt[1]) ref_error("a checker write reached the fabric in lock");
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid[6] && control_wt[1])
        ref_error("a checker read reached the fabric in lock");
      if (m_axi_wvalid && m_axi_wready) begin
        if (fw_beat < 4) begin
          fw_data[fw_beat] = m_axi_wdata;
          fw_strb[fw_beat] = m_axi_wstrb;
        end
        if (faw_head == faw_tail) ref_error("fabric W beat before its AW");
        else if (m_axi_wlast != (fw_beat == faw_len[faw_head%AQ]))
          ref_error("fabric WLAST disagrees with AWLEN");
        if (m_axi_wlast) begin
          if (faw_head != faw_tail) fabric_write();
          fw_beat = 0;
        end else fw_beat = fw_beat + 1;
      end
    end
  end

endmodule
