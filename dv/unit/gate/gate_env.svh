// Gate testbench environment

    // Test status
    string test_name = "";
    string first_error = "";
    int errors = 0;
    bit test_done = 1'b0;

    // Random streams, one per process
    logic [63:0] rng_core = 64'h1;
    logic [63:0] rng_fab = 64'h2;
    logic [63:0] rng_test = 64'h3;

    // Stimulus knobs, percentages unless named otherwise
    int k_aw_idle = 0;
    int k_w_idle = 0;
    int k_ar_idle = 0;
    int k_bready = 100;
    int k_rready = 100;
    int k_f_awready = 100;
    int k_f_wready = 100;
    int k_f_arready = 100;
    int k_f_blat_min = 1;
    int k_f_blat_max = 4;
    int k_f_rlat_min = 1;
    int k_f_rlat_max = 6;
    int k_f_rgap = 0;
    bit k_f_interleave = 1'b0;
    bit f_hold_aw = 1'b0;
    bit f_hold_w = 1'b0;
    logic [39:0] f_err_lo = 40'hff_ffff_ffff;
    logic [39:0] f_err_hi = 40'h00_0000_0000;
    bit drive_in_reset = 1'b0;
    logic [33:0] trace_line = '1;
    logic [6:0] trace_rid = '1;
    bit strict_capacity = 1'b0;

    // Write records
    logic [6:0] w_id [0:WR_N-1];
    logic [39:0] w_addr [0:WR_N-1];
    logic [7:0] w_len [0:WR_N-1];
    logic [2:0] w_size [0:WR_N-1];
    logic [1:0] w_burst [0:WR_N-1];
    logic w_lock [0:WR_N-1];
    logic [3:0] w_cache [0:WR_N-1];
    logic [2:0] w_prot [0:WR_N-1];
    logic [127:0] w_data [0:WR_N*BEATS_MAX-1];
    logic [15:0] w_strb [0:WR_N*BEATS_MAX-1];
    bit w_busy [0:WR_N-1];
    bit w_aw_offered [0:WR_N-1];
    bit w_aw_acc [0:WR_N-1];
    bit w_fab_aw [0:WR_N-1];
    bit w_fab_b [0:WR_N-1];
    logic [1:0] w_fab_resp [0:WR_N-1];
    int w_kind [0:WR_N-1];
    int w_beats_rcv [0:WR_N-1];
    int w_beats_proc [0:WR_N-1];
    int w_unsettled_beats [0:WR_N-1];
    longint w_last_cycle [0:WR_N-1];
    longint w_line_end [0:WR_N-1];
    int wr_next = 0;

    // Read records
    logic [6:0] r_id [0:RD_N-1];
    logic [39:0] r_addr [0:RD_N-1];
    logic [7:0] r_len [0:RD_N-1];
    logic [2:0] r_size [0:RD_N-1];
    logic [1:0] r_burst [0:RD_N-1];
    logic r_lock [0:RD_N-1];
    logic [3:0] r_cache [0:RD_N-1];
    logic [2:0] r_prot [0:RD_N-1];
    logic [127:0] r_exp [0:RD_N*BEATS_MAX-1];
    logic [15:0] r_amb [0:RD_N*BEATS_MAX-1];
    bit r_busy [0:RD_N-1];
    int r_kind [0:RD_N-1];
    int r_beats_rcv [0:RD_N-1];
    bit r_fab_seen [0:RD_N-1];
    logic [127:0] r_dev_value [0:RD_N-1];
    bit r_in_lock [0:RD_N-1];
    bit r_discard_seen [0:RD_N-1];
    longint r_discard_cycle [0:RD_N-1];
    bit r_present [0:RD_N-1];
    longint r_present_cycle [0:RD_N-1];
    longint r_present_minserial [0:RD_N-1];
    bit r_present_logroom [0:RD_N-1];
    int r_skew [0:RD_N-1];
    longint r_accept [0:RD_N-1];
    longint r_serial_before [0:RD_N-1];
    longint r_done_cycle [0:RD_N-1];
    int rd_next = 0;

    // Core-side queues and driver state
    int aw_q[$];
    int w_q[$];
    int ar_q[$];
    int b_pend[$];
    int r_pend[$];
    int pt_w[$];
    int cur_aw = -1;
    int cur_w = -1;
    int cur_wbeat = 0;
    bit w_on = 1'b0;
    int cur_ar = -1;

    // Reference model of the gate: lines in allocation order
    logic [33:0] ml_addr [0:ML_N-1];
    logic [511:0] ml_data [0:ML_N-1];
    logic [63:0] ml_bv [0:ML_N-1];
    logic [2:0] ml_prot [0:ML_N-1];
    logic [3:0] ml_cache [0:ML_N-1];
    bit ml_dev [0:ML_N-1];
    int ml_wr [0:ML_N-1];
    longint ml_serial [0:ML_N-1];
    longint m_head = 0;
    longint m_issue = 0;
    longint m_commit = 0;
    longint m_tail = 0;
    longint line_serial = 0;
    int wm_lines = 1;
    int open_limit = 176;

    // Expected and fabric memories
    logic [7:0] m_exp [0:MEM_BYTES-1];
    logic [7:0] fab_mem [0:MEM_BYTES-1];
    int unsettled [0:MEM_BYTES-1];
    bit fin_amb [0:MEM_BYTES-1];

    // Fabric write records
    logic [6:0] fw_id [0:FW_N-1];
    logic [39:0] fw_addr [0:FW_N-1];
    logic [7:0] fw_len [0:FW_N-1];
    logic [2:0] fw_size [0:FW_N-1];
    logic [1:0] fw_burst [0:FW_N-1];
    logic [127:0] fw_data [0:FW_N*BEATS_MAX-1];
    logic [15:0] fw_strb [0:FW_N*BEATS_MAX-1];
    int fw_beats [0:FW_N-1];
    longint fw_ready [0:FW_N-1];
    int fw_src_kind [0:FW_N-1];
    longint fw_src [0:FW_N-1];
    int fw_first [0:FW_N-1];
    logic [1:0] fw_resp [0:FW_N-1];
    int fw_next = 0;
    int fw_wq[$];
    int fw_bq[$];
    int fw_cur_b = -1;
    logic [127:0] early_data[$];
    logic [15:0] early_strb[$];
    bit early_last[$];

    // Fabric read records
    logic [6:0] fr_id [0:FR_N-1];
    logic [7:0] fr_len [0:FR_N-1];
    logic [127:0] fr_data [0:FR_N*BEATS_MAX-1];
    int fr_sent [0:FR_N-1];
    longint fr_ready [0:FR_N-1];
    int fr_next = 0;
    int fr_q[$];
    int fr_cur = -1;
    bit fr_on = 1'b0;

    // Device model
    int dev_pops = 0;
    int dev_writes = 0;
    logic [63:0] dev_last_write = '0;

    // Event counters and measurements
    int exp_prot_err = 0;
    int cnt_prot_err = 0;
    int exp_write_err = 0;
    int cnt_write_err = 0;
    int max_b_latency = 0;
    int core_w_beats = 0;
    int fab_w_beats = 0;
    int fab_aw_count = 0;
    longint last_fab_w_cycle = -1;
    longint last_core_w_cycle = -1;

    // Fabric AR presentation tracking
    bit far_streak = 1'b0;
    longint far_start = 0;
    longint far_minserial = 0;
    bit far_logroom = 1'b0;
    bit log_room_d1 = 1'b1;
    bit log_room_d2 = 1'b1;
    bit fab_aw_streak = 1'b0;
    longint fab_aw_start = 0;

    // Control output tracking
    bit disc_prev = 1'b0;
    bit pe_busy = 1'b0;
    bit pe_empty = 1'b1;
    bit pe_ckpt = 1'b0;
    int st_busy = 0;
    int st_empty = 0;
    int st_ckpt = 0;
    int reset_cycles = 0;

    // Report an error
    function automatic void tb_error(input string message);
        errors++;
        if (errors == 1) first_error = message;
        if (errors <= 20) $display("ERROR %s @%0d: %s", test_name, now, message);
    endfunction

    function automatic void note(input string message);
        $display("gate %s @%0d: %s", test_name, now, message);
    endfunction

    // Step a xorshift stream
    function automatic logic [63:0] xs_next(input logic [63:0] state);
        logic [63:0] x;
        x = state;
        x = x ^ (x << 13);
        x = x ^ (x >> 7);
        x = x ^ (x << 17);
        return x;
    endfunction

    function automatic int pick_core(input int n);
        rng_core = xs_next(rng_core);
        return (n <= 0) ? 0 : int'(rng_core[50:20] % n);
    endfunction

    function automatic int pick_fab(input int n);
        rng_fab = xs_next(rng_fab);
        return (n <= 0) ? 0 : int'(rng_fab[50:20] % n);
    endfunction

    function automatic int pick(input int n);
        rng_test = xs_next(rng_test);
        return (n <= 0) ? 0 : int'(rng_test[50:20] % n);
    endfunction

    function automatic logic [127:0] rand128();
        logic [127:0] value;
        rng_test = xs_next(rng_test);
        value[63:0] = rng_test;
        rng_test = xs_next(rng_test);
        value[127:64] = rng_test;
        return value;
    endfunction

    // Address helpers
    function automatic bit is_mem(input logic [39:0] addr);
        return addr >= MEM_BASE && addr < MEM_BASE + MEM_BYTES;
    endfunction

    function automatic bit is_dev_addr(input logic [39:0] addr);
        return addr >= DEV_BASE && addr < DEV_BASE + 40'h1000;
    endfunction

    function automatic logic [39:0] beat_addr(input logic [39:0] addr, input logic [7:0] len,
                                              input logic [2:0] size, input logic [1:0] burst,
                                              input int beat);
        logic [39:0] bytes;
        logic [39:0] aligned;
        logic [39:0] wrap_bytes;
        logic [39:0] lower;
        logic [39:0] result;
        bytes = 40'd1 << size;
        aligned = addr & ~(bytes - 40'd1);
        if (burst == `CPO_BURST_FIXED) return addr;
        if (burst == `CPO_BURST_WRAP) begin
            wrap_bytes = bytes * (40'(len) + 40'd1);
            lower = addr & ~(wrap_bytes - 40'd1);
            result = aligned + bytes * 40'(beat);
            if (result >= lower + wrap_bytes) result = result - wrap_bytes;
            return result;
        end
        return (beat == 0) ? addr : aligned + bytes * 40'(beat);
    endfunction

    function automatic bit crosses_line(input logic [39:0] addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst);
        logic [39:0] bytes;
        logic [39:0] last;
        bytes = 40'd1 << size;
        if (burst == `CPO_BURST_WRAP) return bytes * (40'(len) + 40'd1) > 40'd64;
        if (burst == `CPO_BURST_FIXED) last = (addr & ~(bytes - 40'd1)) + bytes - 40'd1;
        else last = (addr & ~(bytes - 40'd1)) + bytes * (40'(len) + 40'd1) - 40'd1;
        return addr[39:6] != last[39:6];
    endfunction

    function automatic logic [127:0] dev_value(input int index);
        logic [31:0] value;
        value = index;
        return {32'hD0D0_0000 + value, ~value, value * 32'd3, 32'h5EED_0000 ^ value};
    endfunction

    function automatic logic [7:0] init_byte(input int index);
        logic [31:0] h;
        h = index * 32'h9E37_79B1;
        return h[23:16] ^ h[7:0];
    endfunction

    // Lines held, open lines and device lines of the open epoch
    function automatic int held_lines();
        return int'(m_tail - m_head);
    endfunction

    function automatic int open_lines();
        return int'(m_tail - m_commit);
    endfunction

    // Open lines that fit in the gate; beats for the rest still wait in its intake
    function automatic int open_in_gate();
        int over;
        over = held_lines() - lines_cfg;
        return over > 0 ? open_lines() - over : open_lines();
    endfunction

    function automatic int open_dev_lines();
        int count;
        count = 0;
        for (longint s = m_commit; s < m_commit + open_in_gate(); s++) if (ml_dev[s % ML_N]) count++;
        return count;
    endfunction

    function automatic longint min_unfreed_serial();
        if (m_head == m_tail) return NO_SERIAL;
        return ml_serial[m_head % ML_N];
    endfunction

    function automatic bit held_device_read();
        foreach (r_pend[i]) begin
            if (r_kind[r_pend[i]] == R_DEVICE && !r_present[r_pend[i]] && r_in_lock[r_pend[i]]
                    && now >= r_accept[r_pend[i]] + longint'(r_skew[r_pend[i]] + 3))
                return 1'b1;
        end
        return 1'b0;
    endfunction

    // Youngest byte a core must see at one memory address
    function automatic logic [7:0] model_byte(input logic [39:0] addr);
        int slot;
        for (longint s = m_tail - 1; s >= m_commit; s--) begin
            slot = int'(s % ML_N);
            if (!ml_dev[slot] && ml_addr[slot] == addr[39:6] && ml_bv[slot][addr[5:0]])
                return ml_data[slot][addr[5:0]*8 +: 8];
        end
        return m_exp[addr[17:0]];
    endfunction

    // Mark bytes of pending normal reads that a later change makes free
    function automatic void mark_pending_reads(input logic [39:0] block, input logic [15:0] strb);
        int r;
        logic [39:0] rb;
        foreach (r_pend[i]) begin
            r = r_pend[i];
            if (r_kind[r] != R_NORMAL) continue;
            for (int b = r_beats_rcv[r]; b <= int'(r_len[r]); b++) begin
                rb = beat_addr(r_addr[r], r_len[r], r_size[r], r_burst[r], b) & ~40'hf;
                if (rb == block) r_amb[r*BEATS_MAX+b] = r_amb[r*BEATS_MAX+b] | strb;
            end
        end
    endfunction

    function automatic void mark_line_reads(input int slot);
        for (int k = 0; k < 4; k++)
            mark_pending_reads({ml_addr[slot], 6'd0} + 40'(k * 16), ml_bv[slot][k*16 +: 16]);
    endfunction

    // Count a beat as unsettled until its B is handed over
    function automatic void unsettle(input int w, input int beat, input int delta);
        logic [39:0] block;
        logic [15:0] strb;
        block = beat_addr(w_addr[w], w_len[w], w_size[w], w_burst[w], beat) & ~40'hf;
        strb = w_strb[w*BEATS_MAX+beat];
        for (int k = 0; k < 16; k++) begin
            if (strb[k] && is_mem(block + 40'(k))) begin
                if (delta > 0 && w_kind[w] == K_PASS)
                    fin_amb[(block + 40'(k)) & 40'h3ffff] = unsettled[(block + 40'(k)) & 40'h3ffff] > 0;
                unsettled[(block + 40'(k)) & 40'h3ffff] += delta;
            end
        end
    endfunction

    // Take one gated beat into the model lines
    function automatic void gate_intake(input int w, input int beat);
        logic [39:0] block;
        logic [15:0] strb;
        logic [127:0] data;
        int slot;
        int blk;
        bit dev;
        bit merge;
        block = beat_addr(w_addr[w], w_len[w], w_size[w], w_burst[w], beat) & ~40'hf;
        strb = w_strb[w*BEATS_MAX+beat];
        data = w_data[w*BEATS_MAX+beat];
        blk = int'(block[5:4]);
        dev = !w_cache[w][`CPO_CACHE_MODIFIABLE];
        merge = 1'b0;
        if (m_tail > m_commit) begin
            slot = int'((m_tail - 1) % ML_N);
            merge = ml_addr[slot] == block[39:6] && ml_prot[slot] == w_prot[w]
                && ml_cache[slot] == w_cache[w] && !ml_dev[slot] && !dev;
        end
        if (!merge) begin
            if (held_lines() >= ML_N - 8) tb_error("model line ring overflow");
            slot = int'(m_tail % ML_N);
            ml_addr[slot] = block[39:6];
            ml_data[slot] = '0;
            ml_bv[slot] = '0;
            ml_prot[slot] = w_prot[w];
            ml_cache[slot] = w_cache[w];
            ml_dev[slot] = dev;
            ml_wr[slot] = w;
            ml_serial[slot] = line_serial;
            line_serial++;
            m_tail++;
        end
        for (int k = 0; k < 16; k++) begin
            if (strb[k]) begin
                ml_data[slot][(blk*16+k)*8 +: 8] = data[k*8 +: 8];
                ml_bv[slot][blk*16+k] = 1'b1;
            end
        end
        if (!dev) mark_pending_reads(block, strb);
    endfunction

    // Apply a pass-through beat to the expected memory
    function automatic void pass_intake(input int w, input int beat);
        logic [39:0] block;
        logic [15:0] strb;
        logic [127:0] data;
        block = beat_addr(w_addr[w], w_len[w], w_size[w], w_burst[w], beat) & ~40'hf;
        strb = w_strb[w*BEATS_MAX+beat];
        data = w_data[w*BEATS_MAX+beat];
        for (int k = 0; k < 16; k++) begin
            if (strb[k] && is_mem(block + 40'(k)))
                m_exp[(block + 40'(k)) & 40'h3ffff] = data[k*8 +: 8];
        end
        mark_pending_reads(block, strb);
    endfunction

    // Process the received beats of a write once its AW is known
    function automatic void process_beats(input int w);
        while (w_beats_proc[w] < w_beats_rcv[w]) begin
            if ((beat_addr(w_addr[w], w_len[w], w_size[w], w_burst[w], w_beats_proc[w]) >> 6) == 40'(trace_line))
                $display("  trace @%0d: write id %0h beat %0d kind %0d strb %h data %h", now, w_id[w],
                         w_beats_proc[w], w_kind[w], w_strb[w*BEATS_MAX+w_beats_proc[w]],
                         w_data[w*BEATS_MAX+w_beats_proc[w]]);
            if (w_kind[w] == K_GATED) begin
                gate_intake(w, w_beats_proc[w]);
                unsettle(w, w_beats_proc[w], 1);
                w_unsettled_beats[w]++;
                w_line_end[w] = m_tail;
            end else if (w_kind[w] == K_PASS) begin
                unsettle(w, w_beats_proc[w], 1);
                w_unsettled_beats[w]++;
                pass_intake(w, w_beats_proc[w]);
            end
            w_beats_proc[w]++;
        end
    endfunction

    // Print what the model knows about one byte, for a failing read
    function automatic void explain_byte(input logic [39:0] addr, input longint accepted);
        int slot;
        $display("  byte %h, read taken @%0d: expected memory %h, fabric memory %h, unsettled %0d",
                 addr, accepted, m_exp[addr & 40'h3ffff], fab_mem[addr & 40'h3ffff],
                 unsettled[addr & 40'h3ffff]);
        for (longint s = m_head; s < m_tail; s++) begin
            slot = int'(s % ML_N);
            if (ml_addr[slot] == addr[39:6] && ml_bv[slot][addr[5:0]])
                $display("  line %0d (%0s) holds %h", s,
                         s >= m_commit ? "open" : (s < m_issue ? "issued" : "committed"),
                         ml_data[slot][addr[5:0]*8 +: 8]);
        end
    endfunction

    // Model events at the core side
    function automatic void model_commit();
        int slot;
        if (trace_line != '1) $display("  trace @%0d: commit of %0d open lines", now, open_lines());
        if (b_pend.size() != 0 || s_axi_awvalid || s_axi_wvalid)
            tb_error("testbench committed with a write in progress");
        for (longint s = m_commit; s < m_tail; s++) begin
            slot = int'(s % ML_N);
            if (ml_dev[slot]) continue;
            for (int k = 0; k < 64; k++) begin
                if (ml_bv[slot][k] && is_mem({ml_addr[slot], 6'd0} + 40'(k))) begin
                    m_exp[({ml_addr[slot], 6'd0} + 40'(k)) & 40'h3ffff] = ml_data[slot][k*8 +: 8];
                    fin_amb[({ml_addr[slot], 6'd0} + 40'(k)) & 40'h3ffff] = 1'b0;
                end
            end
        end
        m_commit = m_tail;
    endfunction

    function automatic void model_discard();
        int w;
        if (trace_line != '1 || trace_rid != '1)
            $display("  trace @%0d: discard of %0d open lines", now, open_lines());
        for (longint s = m_commit; s < m_tail; s++) mark_line_reads(int'(s % ML_N));
        m_tail = m_commit;
        foreach (b_pend[i]) begin
            w = b_pend[i];
            if (w_kind[w] == K_GATED && w_beats_proc[w] <= int'(w_len[w])) w_kind[w] = K_DROPPED;
        end
        foreach (r_pend[i]) begin
            if (r_kind[r_pend[i]] == R_DEVICE && !r_present[r_pend[i]] && !r_discard_seen[r_pend[i]]) begin
                r_discard_seen[r_pend[i]] = 1'b1;
                r_discard_cycle[r_pend[i]] = now;
            end
        end
    endfunction

    function automatic void model_aw_accept(input int w);
        bit refuse;
        if (w < 0) begin
            tb_error("AW handshake with no write presented");
            return;
        end
        w_aw_acc[w] = 1'b1;
        refuse = w_lock[w] || crosses_line(w_addr[w], w_len[w], w_size[w], w_burst[w])
            || (!w_cache[w][`CPO_CACHE_MODIFIABLE] && w_len[w] != 0);
        if (lock_active) begin
            if (refuse) begin
                w_kind[w] = K_REFUSED;
                exp_prot_err++;
            end else if (gate_discard) begin
                w_kind[w] = K_DROPPED;
            end else begin
                w_kind[w] = K_GATED;
            end
        end else begin
            if (held_lines() != 0)
                tb_error($sformatf("write id %0h taken after exit with %0d lines still held",
                                   w_id[w], held_lines()));
            w_kind[w] = K_PASS;
            pt_w.push_back(w);
        end
        b_pend.push_back(w);
        process_beats(w);
    endfunction

    function automatic void model_w_beat(input int w, input int beat);
        if (w < 0) begin
            tb_error("W handshake with no write presented");
            return;
        end
        w_beats_rcv[w]++;
        core_w_beats++;
        last_core_w_cycle = now;
        if (beat == int'(w_len[w])) w_last_cycle[w] = now;
        if (w_aw_acc[w]) process_beats(w);
    endfunction

    function automatic void model_ar_accept(input int r);
        bit refuse;
        logic [39:0] block;
        logic [39:0] addr;
        if (r < 0) begin
            tb_error("AR handshake with no read presented");
            return;
        end
        refuse = r_lock[r] || crosses_line(r_addr[r], r_len[r], r_size[r], r_burst[r])
            || (!r_cache[r][`CPO_CACHE_MODIFIABLE] && r_len[r] != 0);
        r_accept[r] = now;
        r_serial_before[r] = line_serial;
        r_in_lock[r] = lock_active || held_lines() != 0;
        r_skew[r] = lock_active ? int'(cfg_skew) : -3;
        r_discard_seen[r] = gate_discard;
        r_discard_cycle[r] = now;
        if ((lock_active || gate_discard) && refuse) begin
            r_kind[r] = R_REFUSED;
            exp_prot_err++;
        end else if (!r_cache[r][`CPO_CACHE_MODIFIABLE]) begin
            r_kind[r] = R_DEVICE;
        end else begin
            r_kind[r] = R_NORMAL;
        end
        if (!lock_active && !gate_discard && held_lines() != 0 && (r_lock[r] || crosses_line(
                r_addr[r], r_len[r], r_size[r], r_burst[r])))
            tb_error("exclusive or line-crossing read taken while the gate drains after exit");
        if (r_kind[r] == R_NORMAL) begin
            for (int b = 0; b <= int'(r_len[r]); b++) begin
                block = beat_addr(r_addr[r], r_len[r], r_size[r], r_burst[r], b) & ~40'hf;
                r_amb[r*BEATS_MAX+b] = '0;
                for (int k = 0; k < 16; k++) begin
                    addr = block + 40'(k);
                    if (is_mem(addr)) begin
                        r_exp[r*BEATS_MAX+b][k*8 +: 8] = model_byte(addr);
                        if (unsettled[addr & 40'h3ffff] > 0 || fin_amb[addr & 40'h3ffff])
                            r_amb[r*BEATS_MAX+b][k] = 1'b1;
                    end else begin
                        r_exp[r*BEATS_MAX+b][k*8 +: 8] = 8'h00;
                        r_amb[r*BEATS_MAX+b][k] = 1'b1;
                    end
                end
            end
        end
        r_pend.push_back(r);
        if (r_id[r] == trace_rid)
            $display("  trace @%0d: read id %0h addr %h taken, kind %0d, lock %0d, discard %0d, lines %0d open %0d",
                     now, r_id[r], r_addr[r], r_kind[r], r_in_lock[r], gate_discard, held_lines(),
                     open_lines());
    endfunction

    function automatic void model_b(input logic [6:0] id, input logic [1:0] resp);
        int w;
        int at;
        at = -1;
        foreach (b_pend[i]) begin
            if (at < 0 && w_id[b_pend[i]] == id) at = i;
        end
        if (at < 0) begin
            tb_error($sformatf("B with id %0h matches no write", id));
            return;
        end
        w = b_pend[at];
        b_pend.delete(at);
        if (w_beats_rcv[w] <= int'(w_len[w]))
            tb_error($sformatf("B for write id %0h before its last W beat", id));
        case (w_kind[w])
            K_REFUSED: begin
                if (resp != `CPO_RESP_SLVERR)
                    tb_error($sformatf("refused write id %0h got resp %0d, expected SLVERR", id, resp));
            end
            K_PASS: begin
                if (!w_fab_b[w]) tb_error($sformatf("pass-through B id %0h before the fabric B", id));
                else if (resp != w_fab_resp[w])
                    tb_error($sformatf("pass-through B id %0h resp %0d, fabric gave %0d", id, resp,
                                       w_fab_resp[w]));
            end
            default: begin
                if (resp != `CPO_RESP_OKAY)
                    tb_error($sformatf("gated write id %0h got resp %0d, expected OKAY", id, resp));
                // Judge the write by its own lines, because beats of younger writes may wait in
                // the intake while every line is in use
                if (strict_capacity && w_line_end[w] - m_head > longint'(lines_cfg))
                    tb_error($sformatf("write id %0h answered while it needs line %0d of %0d (%0d issued, %0d committed, %0d B at the fabric)",
                                       id, w_line_end[w] - m_head, lines_cfg, m_issue - m_head,
                                       m_commit - m_head, fw_bq.size()));
                if (int'(now - w_last_cycle[w]) > max_b_latency)
                    max_b_latency = int'(now - w_last_cycle[w]);
            end
        endcase
        for (int b = 0; b < w_unsettled_beats[w]; b++) unsettle(w, b, -1);
        w_busy[w] = 1'b0;
    endfunction

    function automatic void model_r(input logic [6:0] id, input logic [127:0] data,
                                    input logic [1:0] resp, input bit last);
        int r;
        int at;
        int beat;
        logic [127:0] expect_data;
        at = -1;
        foreach (r_pend[i]) begin
            if (at < 0 && r_id[r_pend[i]] == id) at = i;
        end
        if (at < 0) begin
            tb_error($sformatf("R with id %0h matches no read", id));
            return;
        end
        r = r_pend[at];
        beat = r_beats_rcv[r];
        if (last != (beat == int'(r_len[r])))
            tb_error($sformatf("read id %0h beat %0d RLAST %0d, length %0d", id, beat, last,
                               r_len[r] + 1));
        case (r_kind[r])
            R_REFUSED: begin
                if (resp != `CPO_RESP_SLVERR || data != '0)
                    tb_error($sformatf("refused read id %0h: resp %0d data %h", id, resp, data));
            end
            R_DEVICE: begin
                if (r_fab_seen[r]) begin
                    if (data != r_dev_value[r] || resp != `CPO_RESP_OKAY)
                        tb_error($sformatf("device read id %0h: data %h, device gave %h", id, data,
                                           r_dev_value[r]));
                end else begin
                    if (data != '0 || resp != `CPO_RESP_OKAY)
                        tb_error($sformatf("unissued device read id %0h: data %h resp %0d", id,
                                           data, resp));
                    if (!r_discard_seen[r])
                        tb_error($sformatf("device read id %0h answered without reaching the fabric",
                                           id));
                    r_present[r] = 1'b1;
                end
            end
            default: begin
                if (!r_fab_seen[r])
                    tb_error($sformatf("read id %0h answered before its AR reached the fabric", id));
                if (resp != `CPO_RESP_OKAY)
                    tb_error($sformatf("read id %0h resp %0d", id, resp));
                expect_data = r_exp[r*BEATS_MAX+beat];
                for (int k = 0; k < 16; k++) begin
                    if (!r_amb[r*BEATS_MAX+beat][k] && data[k*8 +: 8] != expect_data[k*8 +: 8]) begin
                        tb_error($sformatf(
                            "read id %0h addr %h beat %0d byte %0d: got %h, expected %h", id,
                            r_addr[r], beat, k, data[k*8 +: 8], expect_data[k*8 +: 8]));
                        explain_byte(beat_addr(r_addr[r], r_len[r], r_size[r], r_burst[r], beat)
                                     + 40'(k), r_accept[r]);
                        break;
                    end
                end
            end
        endcase
        if (r_id[r] == trace_rid)
            $display("  trace @%0d: read id %0h R beat data %h resp %0d", now, r_id[r], data, resp);
        r_beats_rcv[r]++;
        if (last || r_beats_rcv[r] > int'(r_len[r])) begin
            r_pend.delete(at);
            r_busy[r] = 1'b0;
            r_done_cycle[r] = now;
        end
    endfunction

    // Model events at the fabric side
    function automatic void model_fabric_aw(input int f);
        int w;
        int slot;
        int first;
        int last;
        logic [39:0] addr;
        int at;
        at = -1;
        foreach (pt_w[i]) begin
            if (at < 0 && w_id[pt_w[i]] == fw_id[f]) at = i;
        end
        if (at >= 0) begin
            w = pt_w[at];
            pt_w.delete(at);
            if (fw_addr[f] != w_addr[w] || fw_len[f] != w_len[w] || fw_size[f] != w_size[w]
                    || fw_burst[f] != w_burst[w] || m_axi_awlock != w_lock[w]
                    || m_axi_awcache != w_cache[w] || m_axi_awprot != w_prot[w])
                tb_error($sformatf("pass-through AW id %0h addr %h differs from the core's %h",
                                   fw_id[f], fw_addr[f], w_addr[w]));
            w_fab_aw[w] = 1'b1;
            fw_src_kind[f] = SRC_PASS;
            fw_src[f] = w;
            return;
        end
        if (m_issue >= m_commit) begin
            tb_error($sformatf("fabric AW id %0h addr %h with no committed line to drain", fw_id[f],
                               fw_addr[f]));
            fw_src_kind[f] = -1;
            return;
        end
        slot = int'(m_issue % ML_N);
        for (longint s = m_head; s < m_issue; s++) begin
            if (ml_dev[s % ML_N]) tb_error("line issued while a device line waits for its B");
        end
        fw_src_kind[f] = SRC_LINE;
        fw_src[f] = m_issue;
        if (ml_dev[slot]) begin
            w = ml_wr[slot];
            if (m_head != m_issue)
                tb_error($sformatf("device line %h issued with %0d older lines awaiting B",
                                   w_addr[w], m_issue - m_head));
            if (fw_id[f] != w_id[w] || fw_addr[f] != w_addr[w] || fw_len[f] != 0
                    || fw_size[f] != w_size[w] || fw_burst[f] != w_burst[w]
                    || m_axi_awcache != w_cache[w] || m_axi_awprot != w_prot[w] || m_axi_awlock)
                tb_error($sformatf("device line AW id %0h addr %h, expected id %0h addr %h",
                                   fw_id[f], fw_addr[f], w_id[w], w_addr[w]));
            fw_first[f] = 0;
        end else begin
            first = -1;
            last = -1;
            for (int k = 0; k < 4; k++) begin
                if (ml_bv[slot][k*16 +: 16] != 0) begin
                    if (first < 0) first = k;
                    last = k;
                end
            end
            addr = {ml_addr[slot], 6'd0} + 40'(first * 16);
            if (fw_id[f] != `CPO_NORMAL_FID || fw_addr[f] != addr || fw_len[f] != 8'(last - first)
                    || fw_size[f] != `CPO_SIZE_16B || fw_burst[f] != `CPO_BURST_INCR
                    || m_axi_awlock || m_axi_awcache != ml_cache[slot]
                    || m_axi_awprot != ml_prot[slot])
                tb_error($sformatf(
                    "drained AW id %0h addr %h len %0d size %0d, expected id 0 addr %h len %0d",
                    fw_id[f], fw_addr[f], fw_len[f], fw_size[f], addr, last - first));
            fw_first[f] = first;
        end
        m_issue++;
    endfunction

    function automatic void model_fabric_w(input int f, input int beat, input logic [127:0] data,
                                           input logic [15:0] strb, input bit last);
        int w;
        int slot;
        logic [127:0] expect_data;
        logic [15:0] expect_strb;
        if (fw_src_kind[f] < 0) return;
        if (last != (beat == int'(fw_len[f])))
            tb_error($sformatf("fabric W beat %0d of id %0h has WLAST %0d", beat, fw_id[f], last));
        if (fw_src_kind[f] == SRC_PASS) begin
            w = int'(fw_src[f]);
            expect_data = w_data[w*BEATS_MAX+beat];
            expect_strb = w_strb[w*BEATS_MAX+beat];
        end else begin
            slot = int'(fw_src[f] % ML_N);
            if (ml_dev[slot]) begin
                w = ml_wr[slot];
                expect_data = w_data[w*BEATS_MAX];
                expect_strb = w_strb[w*BEATS_MAX];
            end else begin
                expect_data = ml_data[slot][(fw_first[f]+beat)*128 +: 128];
                expect_strb = ml_bv[slot][(fw_first[f]+beat)*16 +: 16];
            end
        end
        if (strb != expect_strb) begin
            tb_error($sformatf("fabric W id %0h addr %h beat %0d strobe %h, expected %h", fw_id[f],
                               fw_addr[f], beat, strb, expect_strb));
            return;
        end
        for (int k = 0; k < 16; k++) begin
            if (strb[k] && data[k*8 +: 8] != expect_data[k*8 +: 8]) begin
                tb_error($sformatf("fabric W id %0h addr %h beat %0d byte %0d: %h, expected %h",
                                   fw_id[f], fw_addr[f], beat, k, data[k*8 +: 8],
                                   expect_data[k*8 +: 8]));
                break;
            end
        end
    endfunction

    function automatic void model_fabric_b(input int f, input logic [1:0] resp);
        int w;
        if (fw_src_kind[f] == SRC_PASS) begin
            w = int'(fw_src[f]);
            w_fab_b[w] = 1'b1;
            w_fab_resp[w] = resp;
        end else if (fw_src_kind[f] == SRC_LINE) begin
            if (fw_src[f] != m_head)
                tb_error($sformatf("fabric B frees line %0d while line %0d is the oldest",
                                   fw_src[f], m_head));
            m_head++;
            if (resp != `CPO_RESP_OKAY) exp_write_err++;
        end
    endfunction

    // The gate presents an AR: find its read and check the device-read rules
    function automatic int find_fabric_read();
        int r;
        foreach (r_pend[i]) begin
            r = r_pend[i];
            if (r_id[r] == m_axi_arid && !r_fab_seen[r] && r_kind[r] != R_REFUSED) return i;
        end
        return -1;
    endfunction

    function automatic void fabric_ar_present();
        int at;
        int r;
        at = find_fabric_read();
        if (at < 0) return;
        r = r_pend[at];
        r_present[r] = 1'b1;
        r_present_cycle[r] = now;
        if (r_id[r] == trace_rid)
            $display("  trace @%0d: read id %0h presented to the fabric, lines %0d", now, r_id[r],
                     held_lines());
        if (r_kind[r] != R_DEVICE || !r_in_lock[r]) return;
        if (far_minserial < r_serial_before[r])
            tb_error($sformatf("device read id %0h issued before older lines left the gate", r_id[r]));
        if (!far_logroom)
            tb_error($sformatf("device read id %0h issued while the log had no room", r_id[r]));
        if (r_skew[r] >= 0 && now - r_accept[r] < longint'(r_skew[r] + 3))
            tb_error($sformatf("device read id %0h issued %0d cycles after it was taken, skew %0d",
                               r_id[r], now - r_accept[r], r_skew[r]));
        if (r_discard_seen[r] && now > r_discard_cycle[r] + 1)
            tb_error($sformatf("device read id %0h taken @%0d, discard @%0d, issued @%0d",
                               r_id[r], r_accept[r], r_discard_cycle[r], now));
    endfunction

    function automatic void model_fabric_ar(input int f);
        int r;
        int at;
        at = find_fabric_read();
        if (at < 0) begin
            tb_error($sformatf("fabric AR id %0h addr %h matches no pending read", m_axi_arid,
                               m_axi_araddr));
            return;
        end
        r = r_pend[at];
        r_fab_seen[r] = 1'b1;
        if (m_axi_araddr != r_addr[r] || m_axi_arlen != r_len[r] || m_axi_arsize != r_size[r]
                || m_axi_arburst != r_burst[r] || m_axi_arlock != r_lock[r]
                || m_axi_arcache != r_cache[r] || m_axi_arprot != r_prot[r])
            tb_error($sformatf("fabric AR id %0h addr %h differs from the core's addr %h",
                               m_axi_arid, m_axi_araddr, r_addr[r]));
        if (r_kind[r] == R_DEVICE) r_dev_value[r] = fr_data[f*BEATS_MAX];
    endfunction

    // Fabric memory update when a B is presented
    function automatic void fabric_apply(input int f);
        logic [39:0] block;
        logic [15:0] strb;
        logic [127:0] data;
        if ((fw_addr[f] >> 6) == 40'(trace_line))
            $display("  trace @%0d: fabric write id %0h addr %h len %0d beat0 strb %h data %h resp %0d",
                     now, fw_id[f], fw_addr[f], fw_len[f], fw_strb[f*BEATS_MAX], fw_data[f*BEATS_MAX],
                     fw_resp[f]);
        for (int b = 0; b <= int'(fw_len[f]); b++) begin
            block = beat_addr(fw_addr[f], fw_len[f], fw_size[f], fw_burst[f], b) & ~40'hf;
            strb = fw_strb[f*BEATS_MAX+b];
            data = fw_data[f*BEATS_MAX+b];
            if (is_dev_addr(block)) begin
                dev_writes++;
                dev_last_write = data[63:0];
            end
            for (int k = 0; k < 16; k++) begin
                if (strb[k] && is_mem(block + 40'(k))) begin
                    if (fw_resp[f] == `CPO_RESP_OKAY)
                        fab_mem[(block + 40'(k)) & 40'h3ffff] = data[k*8 +: 8];
                    else
                        fin_amb[(block + 40'(k)) & 40'h3ffff] = 1'b1;
                end
            end
        end
    endfunction

    // Per-cycle checks of the control outputs
    function automatic void check_outputs();
        bit exp_busy;
        bit exp_empty;
        bit exp_ckpt;
        int open;
        open = open_in_gate();
        exp_busy = open > 0;
        exp_empty = held_lines() == 0;
        exp_ckpt = lock_active && !gate_discard && (open >= wm_lines || open >= open_limit
            || open_dev_lines() > 0 || (held_device_read() && open > 0));
        st_busy = (exp_busy == pe_busy) ? st_busy + 1 : 0;
        st_empty = (exp_empty == pe_empty) ? st_empty + 1 : 0;
        st_ckpt = (exp_ckpt == pe_ckpt) ? st_ckpt + 1 : 0;
        pe_busy = exp_busy;
        pe_empty = exp_empty;
        pe_ckpt = exp_ckpt;
        if (reset_cycles < 6) return;
        if (st_busy == 6 && gate_open_busy != exp_busy)
            tb_error($sformatf("gate_open_busy %0d with %0d open lines", gate_open_busy, open));
        if (st_empty == 6 && gate_empty != exp_empty)
            tb_error($sformatf("gate_empty %0d with %0d lines held", gate_empty, held_lines()));
        if (st_ckpt == 6 && gate_ckpt_req != exp_ckpt)
            tb_error($sformatf("gate_ckpt_req %0d, expected %0d (open %0d, watermark %0d lines, device lines %0d, held device read %0d)",
                               gate_ckpt_req, exp_ckpt, open, wm_lines, open_dev_lines(),
                               held_device_read()));
    endfunction

    // Check the ports are closed in reset and in cycle 0
    function automatic void check_in_reset();
        if ({s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid,
             m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready} !== 10'd0)
            tb_error($sformatf("valid or ready high in reset or cycle 0: awr %0d wr %0d arr %0d bv %0d rv %0d awv %0d wv %0d arv %0d br %0d rr %0d",
                               s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid,
                               s_axi_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid,
                               m_axi_bready, m_axi_rready));
    endfunction

    // Check every ready is high in cycle 1
    function automatic void check_ports_open();
        if ({s_axi_awready, s_axi_wready, s_axi_arready, m_axi_bready, m_axi_rready} !== 5'h1f)
            tb_error($sformatf("ready low in cycle 1: awr %0d wr %0d arr %0d br %0d rr %0d",
                               s_axi_awready, s_axi_wready, s_axi_arready, m_axi_bready,
                               m_axi_rready));
    endfunction

    // Monitor and model: one process so every event of a cycle is seen in a fixed order
    task automatic monitor_cycle();
        int f;
        logic [39:0] block;

        // Commit and discard
        if (epoch_commit) model_commit();
        if (gate_discard && !disc_prev) model_discard();
        disc_prev = gate_discard;

        // Core-side handshakes
        if (s_axi_awvalid && s_axi_awready) model_aw_accept(cur_aw);
        if (s_axi_wvalid && s_axi_wready) model_w_beat(cur_w, cur_wbeat);
        if (s_axi_arvalid && s_axi_arready) model_ar_accept(cur_ar);

        // Fabric B completes a write, before a pass-through B of the same cycle
        if (m_axi_bvalid && m_axi_bready) begin
            model_fabric_b(fw_cur_b, m_axi_bresp);
            foreach (fw_bq[i]) begin
                if (fw_bq[i] == fw_cur_b) begin
                    fw_bq.delete(i);
                    break;
                end
            end
            fw_cur_b = -1;
        end
        if (s_axi_bvalid && s_axi_bready) model_b(s_axi_bid, s_axi_bresp);
        if (s_axi_rvalid && s_axi_rready) model_r(s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast);

        // Fabric AW opens a write
        if (m_axi_awvalid && !fab_aw_streak) begin
            fab_aw_streak = 1'b1;
            fab_aw_start = now;
        end
        if (m_axi_awvalid && m_axi_awready) begin
            fab_aw_streak = 1'b0;
            fab_aw_count++;
            f = fw_next % FW_N;
            fw_next++;
            fw_id[f] = m_axi_awid;
            fw_addr[f] = m_axi_awaddr;
            fw_len[f] = m_axi_awlen;
            fw_size[f] = m_axi_awsize;
            fw_burst[f] = m_axi_awburst;
            fw_beats[f] = 0;
            fw_resp[f] = (m_axi_awaddr >= f_err_lo && m_axi_awaddr <= f_err_hi)
                ? `CPO_RESP_SLVERR : `CPO_RESP_OKAY;
            model_fabric_aw(f);
            fw_wq.push_back(f);
            while (early_data.size() > 0 && fw_wq.size() > 0) begin
                fabric_w_beat(early_data.pop_front(), early_strb.pop_front(),
                              early_last.pop_front());
            end
        end

        // Fabric W beats
        if (m_axi_wvalid && m_axi_wready) begin
            fab_w_beats++;
            last_fab_w_cycle = now;
            if (fw_wq.size() == 0) begin
                early_data.push_back(m_axi_wdata);
                early_strb.push_back(m_axi_wstrb);
                early_last.push_back(m_axi_wlast);
            end else begin
                fabric_w_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
            end
        end

        // Fabric R beats
        if (m_axi_rvalid && m_axi_rready) begin
            fr_sent[fr_cur]++;
            fr_on = 1'b0;
            if (fr_sent[fr_cur] > int'(fr_len[fr_cur])) begin
                foreach (fr_q[i]) begin
                    if (fr_q[i] == fr_cur) begin
                        fr_q.delete(i);
                        break;
                    end
                end
                fr_cur = -1;
            end else if (k_f_interleave) begin
                fr_cur = -1;
            end
        end

        // Fabric AR, with the state seen when it was first presented
        if (m_axi_arvalid && !far_streak) begin
            far_streak = 1'b1;
            far_start = now;
            far_minserial = min_unfreed_serial();
            far_logroom = log_room || log_room_d1 || log_room_d2;
            fabric_ar_present();
        end
        if (m_axi_arvalid && m_axi_arready) begin
            far_streak = 1'b0;
            f = fr_next % FR_N;
            fr_next++;
            fr_id[f] = m_axi_arid;
            fr_len[f] = m_axi_arlen;
            fr_sent[f] = 0;
            fr_ready[f] = now + k_f_rlat_min + pick_fab(k_f_rlat_max - k_f_rlat_min + 1);
            for (int b = 0; b <= int'(m_axi_arlen); b++) begin
                block = beat_addr(m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, b)
                    & ~40'hf;
                if (is_dev_addr(block)) begin
                    fr_data[f*BEATS_MAX+b] = dev_value(dev_pops);
                    dev_pops++;
                end else begin
                    for (int k = 0; k < 16; k++) begin
                        fr_data[f*BEATS_MAX+b][k*8 +: 8] = is_mem(block + 40'(k))
                            ? fab_mem[(block + 40'(k)) & 40'h3ffff] : 8'h00;
                    end
                end
            end
            model_fabric_ar(f);
            fr_q.push_back(f);
        end

        // Control outputs and event pulses
        if (gate_prot_error) cnt_prot_err++;
        if (gate_write_error) cnt_write_err++;
        check_outputs();
        log_room_d2 = log_room_d1;
        log_room_d1 = log_room;
    endtask

    task automatic fabric_w_beat(input logic [127:0] data, input logic [15:0] strb, input bit last);
        int f;
        int beat;
        f = fw_wq[0];
        beat = fw_beats[f];
        if (beat < BEATS_MAX) begin
            fw_data[f*BEATS_MAX+beat] = data;
            fw_strb[f*BEATS_MAX+beat] = strb;
        end
        model_fabric_w(f, beat, data, strb, last);
        fw_beats[f]++;
        if (last || fw_beats[f] > int'(fw_len[f])) begin
            void'(fw_wq.pop_front());
            fw_ready[f] = now + k_f_blat_min + pick_fab(k_f_blat_max - k_f_blat_min + 1);
            fw_bq.push_back(f);
        end
    endtask

    // Core-side drivers
    task automatic drive_core();
        if (s_axi_awvalid && s_axi_awready && rst_n) cur_aw = -1;
        if (cur_aw < 0 && aw_q.size() > 0 && pick_core(100) >= k_aw_idle) begin
            cur_aw = aw_q.pop_front();
            w_aw_offered[cur_aw] = 1'b1;
        end
        s_axi_awvalid <= cur_aw >= 0;
        if (cur_aw >= 0) begin
            s_axi_awid <= w_id[cur_aw];
            s_axi_awaddr <= w_addr[cur_aw];
            s_axi_awlen <= w_len[cur_aw];
            s_axi_awsize <= w_size[cur_aw];
            s_axi_awburst <= w_burst[cur_aw];
            s_axi_awlock <= w_lock[cur_aw];
            s_axi_awcache <= w_cache[cur_aw];
            s_axi_awprot <= w_prot[cur_aw];
        end

        if (s_axi_wvalid && s_axi_wready && rst_n) begin
            w_on = 1'b0;
            cur_wbeat++;
            if (cur_wbeat > int'(w_len[cur_w])) begin
                void'(w_q.pop_front());
                cur_w = -1;
                cur_wbeat = 0;
            end
        end
        if (cur_w < 0 && w_q.size() > 0) begin
            if (w_aw_offered[w_q[0]]) begin
                cur_w = w_q[0];
                cur_wbeat = 0;
            end
        end
        if (cur_w >= 0 && !w_on && pick_core(100) >= k_w_idle) w_on = 1'b1;
        s_axi_wvalid <= w_on;
        if (cur_w >= 0) begin
            s_axi_wdata <= w_data[cur_w*BEATS_MAX+cur_wbeat];
            s_axi_wstrb <= w_strb[cur_w*BEATS_MAX+cur_wbeat];
            s_axi_wlast <= cur_wbeat == int'(w_len[cur_w]);
        end

        s_axi_bready <= pick_core(100) < k_bready;

        if (s_axi_arvalid && s_axi_arready && rst_n) cur_ar = -1;
        if (cur_ar < 0 && ar_q.size() > 0 && pick_core(100) >= k_ar_idle) cur_ar = ar_q.pop_front();
        s_axi_arvalid <= cur_ar >= 0;
        if (cur_ar >= 0) begin
            s_axi_arid <= r_id[cur_ar];
            s_axi_araddr <= r_addr[cur_ar];
            s_axi_arlen <= r_len[cur_ar];
            s_axi_arsize <= r_size[cur_ar];
            s_axi_arburst <= r_burst[cur_ar];
            s_axi_arlock <= r_lock[cur_ar];
            s_axi_arcache <= r_cache[cur_ar];
            s_axi_arprot <= r_prot[cur_ar];
        end

        s_axi_rready <= pick_core(100) < k_rready;
    endtask

    // Fabric drivers
    task automatic drive_fabric();
        int choice;
        int count;
        bit older;

        m_axi_awready <= !f_hold_aw && pick_fab(100) < k_f_awready;
        m_axi_wready <= !f_hold_w && pick_fab(100) < k_f_wready;
        m_axi_arready <= pick_fab(100) < k_f_arready;

        // Pick a B among the oldest write of each ID that is due
        if (fw_cur_b < 0) begin
            count = 0;
            choice = -1;
            for (int i = 0; i < fw_bq.size(); i++) begin
                older = 1'b0;
                for (int j = 0; j < i; j++) if (fw_id[fw_bq[j]] == fw_id[fw_bq[i]]) older = 1'b1;
                if (!older && fw_ready[fw_bq[i]] <= now) begin
                    count++;
                    if (pick_fab(count) == 0) choice = fw_bq[i];
                end
            end
            if (choice >= 0) begin
                fw_cur_b = choice;
                fabric_apply(choice);
            end
        end
        m_axi_bvalid <= fw_cur_b >= 0;
        if (fw_cur_b >= 0) begin
            m_axi_bid <= fw_id[fw_cur_b];
            m_axi_bresp <= fw_resp[fw_cur_b];
        end

        // Pick an R burst among the oldest read of each ID that is due
        if (fr_cur < 0) begin
            count = 0;
            choice = -1;
            for (int i = 0; i < fr_q.size(); i++) begin
                older = 1'b0;
                for (int j = 0; j < i; j++) if (fr_id[fr_q[j]] == fr_id[fr_q[i]]) older = 1'b1;
                if (!older && fr_ready[fr_q[i]] <= now
                        && (fr_sent[fr_q[i]] == 0 || k_f_interleave)) begin
                    count++;
                    if (pick_fab(count) == 0) choice = fr_q[i];
                end
            end
            fr_cur = choice;
        end
        if (fr_cur >= 0 && !fr_on && pick_fab(100) >= k_f_rgap) fr_on = 1'b1;
        m_axi_rvalid <= fr_on;
        if (fr_cur >= 0) begin
            m_axi_rid <= fr_id[fr_cur];
            m_axi_rdata <= fr_data[fr_cur*BEATS_MAX+fr_sent[fr_cur]];
            m_axi_rresp <= `CPO_RESP_OKAY;
            m_axi_rlast <= fr_sent[fr_cur] == int'(fr_len[fr_cur]);
        end
    endtask

    // Clear every queue and record, used at reset
    function automatic void clear_state();
        aw_q = {};
        w_q = {};
        ar_q = {};
        b_pend = {};
        r_pend = {};
        pt_w = {};
        cur_aw = -1;
        cur_w = -1;
        cur_wbeat = 0;
        w_on = 1'b0;
        cur_ar = -1;
        for (int i = 0; i < WR_N; i++) w_busy[i] = 1'b0;
        for (int i = 0; i < RD_N; i++) r_busy[i] = 1'b0;
        m_head = m_tail;
        m_issue = m_tail;
        m_commit = m_tail;
        fw_wq = {};
        fw_bq = {};
        fw_cur_b = -1;
        early_data = {};
        early_strb = {};
        early_last = {};
        fr_q = {};
        fr_cur = -1;
        fr_on = 1'b0;
        far_streak = 1'b0;
        fab_aw_streak = 1'b0;
        disc_prev = 1'b0;
        for (int i = 0; i < MEM_BYTES; i++) begin
            m_exp[i] = fab_mem[i];
            unsettled[i] = 0;
        end
    endfunction

    // Main clocked process
    always @(posedge clk) begin
        now <= now + 1;
        if (!rst_n) begin
            if (reset_cycles == 0 && now > 0) check_in_reset();
            reset_cycles = 0;
            if (!drive_in_reset) begin
                s_axi_awvalid <= 1'b0;
                s_axi_wvalid <= 1'b0;
                s_axi_arvalid <= 1'b0;
                s_axi_bready <= 1'b0;
                s_axi_rready <= 1'b0;
            end else begin
                drive_core();
            end
            m_axi_awready <= drive_in_reset;
            m_axi_wready <= drive_in_reset;
            m_axi_arready <= drive_in_reset;
            m_axi_bvalid <= 1'b0;
            m_axi_rvalid <= 1'b0;
        end else begin
            // Cycle 0 is still closed and cycle 1 open
            if (reset_cycles == 0 && now > 0) check_in_reset();
            if (reset_cycles == 1) check_ports_open();
            reset_cycles++;
            monitor_cycle();
            drive_core();
            drive_fabric();
        end
    end

    // Stimulus helpers, called from the test process at the falling edge
    task automatic cycles(input int count);
        repeat (count) @(negedge clk);
    endtask

    function automatic int new_write(input logic [6:0] id, input logic [39:0] addr, input int len,
                                     input int size, input logic [1:0] burst, input bit lock,
                                     input logic [3:0] cache, input logic [2:0] prot);
        int w;
        w = wr_next % WR_N;
        if (w_busy[w]) tb_error("write record ring overflow");
        wr_next++;
        w_busy[w] = 1'b1;
        w_id[w] = id;
        w_addr[w] = addr;
        w_len[w] = 8'(len);
        w_size[w] = 3'(size);
        w_burst[w] = burst;
        w_lock[w] = lock;
        w_cache[w] = cache;
        w_prot[w] = prot;
        w_aw_offered[w] = 1'b0;
        w_aw_acc[w] = 1'b0;
        w_fab_aw[w] = 1'b0;
        w_fab_b[w] = 1'b0;
        w_kind[w] = -1;
        w_beats_rcv[w] = 0;
        w_beats_proc[w] = 0;
        w_unsettled_beats[w] = 0;
        w_line_end[w] = 0;
        for (int b = 0; b < BEATS_MAX; b++) begin
            w_data[w*BEATS_MAX+b] = '0;
            w_strb[w*BEATS_MAX+b] = '0;
        end
        return w;
    endfunction

    function automatic int new_read(input logic [6:0] id, input logic [39:0] addr, input int len,
                                    input int size, input logic [1:0] burst, input bit lock,
                                    input logic [3:0] cache, input logic [2:0] prot);
        int r;
        r = rd_next % RD_N;
        if (r_busy[r]) tb_error("read record ring overflow");
        rd_next++;
        r_busy[r] = 1'b1;
        r_id[r] = id;
        r_addr[r] = addr;
        r_len[r] = 8'(len);
        r_size[r] = 3'(size);
        r_burst[r] = burst;
        r_lock[r] = lock;
        r_cache[r] = cache;
        r_prot[r] = prot;
        r_kind[r] = -1;
        r_beats_rcv[r] = 0;
        r_fab_seen[r] = 1'b0;
        r_present[r] = 1'b0;
        r_discard_seen[r] = 1'b0;
        r_done_cycle[r] = -1;
        return r;
    endfunction

    function automatic void issue_write(input int w);
        aw_q.push_back(w);
        w_q.push_back(w);
    endfunction

    function automatic void issue_read(input int r);
        ar_q.push_back(r);
    endfunction

    // A store of 1 to 16 bytes, aligned to its size
    function automatic int store(input logic [6:0] id, input logic [39:0] addr, input int nbytes,
                                 input logic [127:0] value, input logic [2:0] prot);
        int w;
        int size;
        size = 0;
        while ((1 << size) < nbytes) size++;
        w = new_write(id, addr, 0, size, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, prot);
        for (int j = 0; j < nbytes; j++) begin
            w_data[w*BEATS_MAX][(int'(addr[3:0]) + j)*8 +: 8] = value[j*8 +: 8];
            w_strb[w*BEATS_MAX][int'(addr[3:0]) + j] = 1'b1;
        end
        issue_write(w);
        return w;
    endfunction

    // A full 64-byte line in four beats
    function automatic int line_write(input logic [6:0] id, input logic [39:0] line_addr,
                                      input logic [2:0] prot);
        int w;
        w = new_write(id, {line_addr[39:6], 6'd0}, 3, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, prot);
        for (int b = 0; b < 4; b++) begin
            w_data[w*BEATS_MAX+b] = rand128();
            w_strb[w*BEATS_MAX+b] = 16'hffff;
        end
        issue_write(w);
        return w;
    endfunction

    // A single 16-byte beat with random strobes
    function automatic int beat_write(input logic [6:0] id, input logic [39:0] addr);
        int w;
        logic [15:0] strb;
        w = new_write(id, {addr[39:4], 4'd0}, 0, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        strb = 16'(rand128());
        if (strb == 0) strb = 16'h0001;
        w_data[w*BEATS_MAX] = rand128();
        w_strb[w*BEATS_MAX] = strb;
        issue_write(w);
        return w;
    endfunction

    function automatic int dev_write(input logic [6:0] id, input logic [39:0] addr,
                                     input logic [63:0] value);
        int w;
        w = new_write(id, {addr[39:3], 3'd0}, 0, 3, `CPO_BURST_INCR, 1'b0, CACHE_DEVICE, 3'd0);
        w_data[w*BEATS_MAX][int'(addr[3])*64 +: 64] = value;
        w_strb[w*BEATS_MAX][int'(addr[3])*8 +: 8] = 8'hff;
        issue_write(w);
        return w;
    endfunction

    function automatic int load(input logic [6:0] id, input logic [39:0] addr, input int len);
        int r;
        r = new_read(id, {addr[39:4], 4'd0}, len, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        issue_read(r);
        return r;
    endfunction

    function automatic int dev_read(input logic [6:0] id, input logic [39:0] addr);
        int r;
        r = new_read(id, {addr[39:3], 3'd0}, 0, 3, `CPO_BURST_INCR, 1'b0, CACHE_DEVICE, 3'd0);
        issue_read(r);
        return r;
    endfunction

    // Waits, each bounded
    function automatic bit writes_busy();
        return aw_q.size() != 0 || cur_aw >= 0 || w_q.size() != 0 || b_pend.size() != 0;
    endfunction

    function automatic bit normal_reads_busy();
        if (ar_q.size() != 0 || cur_ar >= 0) return 1'b1;
        foreach (r_pend[i]) if (r_kind[r_pend[i]] != R_DEVICE) return 1'b1;
        return 1'b0;
    endfunction

    function automatic bit reads_busy();
        return ar_q.size() != 0 || cur_ar >= 0 || r_pend.size() != 0;
    endfunction

    function automatic bit fabric_busy();
        return fw_wq.size() != 0 || fw_bq.size() != 0 || fw_cur_b >= 0 || fr_q.size() != 0
            || early_data.size() != 0;
    endfunction

    task automatic wait_writes(input string what);
        int count;
        count = 0;
        while (writes_busy() && count < WAIT_LIMIT) begin
            @(negedge clk);
            count++;
        end
        if (writes_busy()) tb_error($sformatf("timeout waiting for write responses (%s)", what));
    endtask

    task automatic wait_reads(input string what);
        int count;
        count = 0;
        while (reads_busy() && count < WAIT_LIMIT) begin
            @(negedge clk);
            count++;
        end
        if (reads_busy()) tb_error($sformatf("timeout waiting for read data (%s)", what));
    endtask

    task automatic wait_normal_reads(input string what);
        int count;
        count = 0;
        while (normal_reads_busy() && count < WAIT_LIMIT) begin
            @(negedge clk);
            count++;
        end
        if (normal_reads_busy()) tb_error($sformatf("timeout waiting for read data (%s)", what));
    endtask

    task automatic wait_drained(input string what);
        int count;
        count = 0;
        while ((m_head != m_tail || fabric_busy()) && count < WAIT_LIMIT) begin
            @(negedge clk);
            count++;
        end
        if (m_head != m_tail || fabric_busy())
            tb_error($sformatf("timeout waiting for the gate to drain (%s), %0d lines held",
                               what, held_lines()));
        cycles(8);
    endtask

    // Pair control, as the sequencer drives it
    task automatic enter_lock(input int wmark, input int skew);
        // The register file loads its active copy at the load pulse, so new values follow it
        cfg_load = 1'b1;
        cycles(1);
        cfg_load = 1'b0;
        cfg_wmark = 7'(wmark);
        cfg_skew = 5'(skew);
        open_limit = (lines_cfg * 11) / 16;
        wm_lines = (wmark * open_limit) / 100;
        if (wm_lines < 1) wm_lines = 1;
        cycles(4);
        lock_active = 1'b1;
        cycles(1);
    endtask

    task automatic commit_epoch();
        wait_writes("commit");
        epoch_commit = 1'b1;
        cycles(1);
        epoch_commit = 1'b0;
    endtask

    task automatic discard_epoch(input int length);
        gate_discard = 1'b1;
        cycles(length);
        gate_discard = 1'b0;
    endtask

    task automatic exit_lock();
        wait_writes("exit");
        lock_active = 1'b0;
        cycles(1);
    endtask

    // Restore default knobs
    task automatic default_knobs();
        k_aw_idle = 0;
        k_w_idle = 0;
        k_ar_idle = 0;
        k_bready = 100;
        k_rready = 100;
        k_f_awready = 100;
        k_f_wready = 100;
        k_f_arready = 100;
        k_f_blat_min = 1;
        k_f_blat_max = 4;
        k_f_rlat_min = 1;
        k_f_rlat_max = 6;
        k_f_rgap = 0;
        k_f_interleave = 1'b0;
        f_hold_aw = 1'b0;
        f_hold_w = 1'b0;
    endtask

    task automatic random_knobs();
        k_aw_idle = pick(40);
        k_w_idle = pick(30);
        k_ar_idle = pick(40);
        k_bready = 50 + pick(51);
        k_rready = 50 + pick(51);
        k_f_awready = 30 + pick(71);
        k_f_wready = 30 + pick(71);
        k_f_arready = 30 + pick(71);
        k_f_blat_min = 1 + pick(4);
        k_f_blat_max = k_f_blat_min + pick(30);
        k_f_rlat_min = 1 + pick(4);
        k_f_rlat_max = k_f_rlat_min + pick(30);
        k_f_rgap = pick(30);
        k_f_interleave = pick(2) == 1;
    endtask

    // Final checks of every test
    task automatic finish_test();
        int bad;
        bit was_locked;
        was_locked = lock_active;
        wait_writes("end of test");
        wait_reads("end of test");
        if (open_lines() != 0) tb_error("test ended with an open epoch");
        wait_drained("end of test");
        if (exp_prot_err != cnt_prot_err)
            tb_error($sformatf("gate_prot_error pulsed %0d times, expected %0d", cnt_prot_err,
                               exp_prot_err));
        if (exp_write_err != cnt_write_err)
            tb_error($sformatf("gate_write_error pulsed %0d times, expected %0d", cnt_write_err,
                               exp_write_err));
        if (pt_w.size() != 0) tb_error("pass-through write never reached the fabric");
        if (!gate_empty) tb_error("gate_empty low at the end of the test");
        bad = 0;
        for (int i = 0; i < MEM_BYTES; i++) begin
            if (!fin_amb[i] && fab_mem[i] !== m_exp[i]) begin
                bad++;
                if (bad == 1)
                    tb_error($sformatf("memory %h is %h, expected %h", MEM_BASE + 40'(i), fab_mem[i],
                                       m_exp[i]));
            end
        end
        if (bad > 0) tb_error($sformatf("%0d memory bytes differ", bad));
        note($sformatf("final memory checked, %0d device writes, %0d device reads, lock %0d",
                       dev_writes, dev_pops, was_locked));
        test_done = 1'b1;
        if (errors == 0) $display("PASS %s", test_name);
        else $display("FAIL %s: %s", test_name, first_error);
        $finish;
    endtask
