// Gate tests

    // A single 16-byte beat with given strobes and data
    function automatic int beat_strb(input logic [6:0] id, input logic [39:0] addr,
                                     input logic [15:0] strb, input logic [127:0] data);
        int w;
        w = new_write(id, {addr[39:4], 4'd0}, 0, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        w_data[w*BEATS_MAX] = data;
        w_strb[w*BEATS_MAX] = strb;
        issue_write(w);
        return w;
    endfunction

    function automatic logic [39:0] mem_line(input int index);
        return MEM_BASE + 40'(index * 64);
    endfunction

    task automatic wait_accepted(input int r);
        int count;
        count = 0;
        while (r_kind[r] < 0 && count < WAIT_LIMIT) begin
            @(negedge clk);
            count++;
        end
        if (r_kind[r] < 0) tb_error("timeout waiting for a read to be taken");
    endtask

    // Passing traffic of both cores in split mode
    task automatic t_passthrough();
        int core;
        int op;
        logic [6:0] id;
        logic [39:0] addr;
        int w;
        int r;
        int dev_read_at [0:1];
        dev_read_at[0] = -1;
        dev_read_at[1] = -1;
        note("split mode, both cores, random traffic through the pass-through");
        random_knobs();
        for (int i = 0; i < 400; i++) begin
            core = pick(2);
            id = {core[0], 6'(pick(8))};
            addr = MEM_BASE + 40'(core * 16'h4000) + 40'(pick(256) * 16);
            if (pick(10) == 0) addr = MEM_BASE + 40'h8000 + 40'(pick(16) * 16);
            op = pick(100);
            if (op < 35) begin
                void'(beat_write(id, addr));
            end else if (op < 50) begin
                void'(line_write(id, addr, 3'd0));
            end else if (op < 55) begin
                w = new_write(id, addr, 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
                w_data[w*BEATS_MAX] = rand128();
                w_strb[w*BEATS_MAX] = 16'hffff;
                issue_write(w);
            end else if (op < 60) begin
                w = new_write(id, {addr[39:6], 6'd48}, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL,
                              3'd0);
                for (int b = 0; b < 2; b++) begin
                    w_data[w*BEATS_MAX+b] = rand128();
                    w_strb[w*BEATS_MAX+b] = 16'hffff;
                end
                issue_write(w);
            end else if (op < 65) begin
                void'(dev_write({core[0], 6'h3f}, DEV_BASE + 40'(8 * pick(8)), 64'(i)));
            end else if (op < 85) begin
                void'(load(id, addr, pick(4) > 2 ? 0 : 0));
            end else if (op < 90) begin
                r = new_read(id, {addr[39:6], 6'd48}, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL,
                             3'd0);
                issue_read(r);
            end else if (op < 93) begin
                r = new_read(id, addr, 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
                issue_read(r);
            end else if (dev_read_at[core] < 0 || !r_busy[dev_read_at[core]]) begin
                dev_read_at[core] = dev_read({core[0], 6'h3e}, DEV_BASE + 40'h100);
            end
            cycles(pick(3));
            while (b_pend.size() + aw_q.size() > 60 || r_pend.size() + ar_q.size() > 60)
                cycles(1);
            if (i % 100 == 99) note($sformatf("%0d operations issued", i + 1));
        end
        wait_writes("pass-through");
        wait_reads("pass-through");
    endtask

    // A write merges only into the youngest line of all
    task automatic t_merge_youngest();
        logic [39:0] x;
        logic [39:0] y;
        x = MEM_BASE + 40'h1008;
        y = MEM_BASE + 40'h2000;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        note("ID 1 writes X = a, ID 3 writes Y, ID 2 writes X = b, ID 1 writes X = c");
        void'(store(7'h01, x, 8, 128'haaaa_aaaa_aaaa_aaaa, 3'd0));
        wait_writes("X = a");
        void'(store(7'h03, y, 8, 128'h3333_3333_3333_3333, 3'd0));
        wait_writes("Y");
        void'(store(7'h02, x, 8, 128'hbbbb_bbbb_bbbb_bbbb, 3'd0));
        wait_writes("X = b");
        void'(store(7'h01, x, 8, 128'hcccc_cccc_cccc_cccc, 3'd0));
        wait_writes("X = c");
        void'(load(7'h05, x, 0));
        void'(load(7'h06, x, 3));
        wait_reads("read X");
        if (open_lines() != 3) tb_error($sformatf("model holds %0d open lines, expected 3", open_lines()));

        note("other attributes allocate, the same line and attributes merge across IDs");
        void'(store(7'h01, x + 40'd8, 8, 128'h1111, 3'd2));
        void'(store(7'h02, x + 40'd24, 8, 128'h2222, 3'd2));
        void'(store(7'h03, x + 40'd32, 8, 128'h4444, 3'd0));
        wait_writes("attributes");
        void'(load(7'h07, x, 3));
        wait_reads("read line");
        commit_epoch();

        note("after a commit and after a device write, X takes a new line");
        void'(store(7'h04, x, 8, 128'hdddd_dddd_dddd_dddd, 3'd0));
        void'(dev_write(7'h3f, DEV_BASE, 64'h60));
        void'(store(7'h04, x + 40'd8, 8, 128'heeee_eeee_eeee_eeee, 3'd0));
        wait_writes("second epoch");
        void'(load(7'h08, x, 3));
        wait_reads("read after commit");
        commit_epoch();
        note("release the fabric and check the drained sequence");
        f_hold_aw = 1'b0;
        wait_drained("merge");
        void'(load(7'h09, x, 3));
        wait_reads("read after drain");
    endtask

    // Normal lines keep their order although the fabric reorders IDs
    task automatic t_cross_id_order();
        int rounds;
        logic [39:0] x;
        rounds = (lines_cfg == SMALL_LINES) ? 20 : 40;
        enter_lock(100, 2);
        k_f_blat_min = 1;
        k_f_blat_max = 40;
        k_f_awready = 70;
        note($sformatf("%0d rounds of X = 1 under ID 1, B, X = 2 under ID 2, DATA then GO", rounds));
        for (int i = 0; i < rounds; i++) begin
            x = MEM_BASE + 40'h3000 + 40'(pick(4) * 64) + 40'(pick(8) * 8);
            void'(store(7'h01, x, 8, 128'(64'h1000 + i), 3'd0));
            wait_writes("X = 1");
            void'(store(7'(2 + pick(6)), MEM_BASE + 40'h3400 + 40'(pick(8) * 64), 8, rand128(), 3'd0));
            void'(store(7'h02, x, 8, 128'(64'h2000 + i), 3'd0));
            void'(store(7'h05, MEM_BASE + 40'h3800, 8, 128'(i), 3'd0));
            void'(dev_write(7'h3f, DEV_BASE + 40'(8 * (i % 4)), 64'(i)));
            commit_epoch();
            if (i % 10 == 9) note($sformatf("%0d rounds committed", i + 1));
        end
        wait_drained("cross ID");
        if (dev_writes != rounds)
            tb_error($sformatf("device saw %0d writes, expected %0d", dev_writes, rounds));
    endtask

    // Commit, discard, and the empty cases of both
    task automatic t_commit_discard();
        enter_lock(75, 3);
        note("epoch 1 commits");
        for (int i = 0; i < 4; i++) void'(line_write(7'(i), mem_line(200 + i), 3'd0));
        void'(beat_write(7'h05, mem_line(201) + 40'd16));
        commit_epoch();
        note("epoch 2 is discarded");
        k_f_awready = 40;
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), mem_line(200 + i), 3'd0));
        void'(beat_write(7'h06, mem_line(210)));
        wait_writes("epoch 2");
        void'(load(7'h08, mem_line(200), 3));
        void'(load(7'h09, mem_line(210), 0));
        wait_reads("epoch 2 reads");
        discard_epoch(16);
        note("reads after the discard see epoch 1");
        void'(load(7'h08, mem_line(200), 3));
        void'(load(7'h09, mem_line(210), 0));
        void'(load(7'h0a, mem_line(201), 3));
        wait_reads("after discard");
        note("empty commit and empty discard");
        commit_epoch();
        discard_epoch(16);
        note("epoch 3 commits");
        for (int i = 0; i < 3; i++) void'(beat_write(7'(i), mem_line(202) + 40'(16 * i)));
        commit_epoch();
        wait_drained("commit and discard");
        void'(load(7'h08, mem_line(202), 3));
        wait_reads("final read");
    endtask

    // Several committed epochs queue behind a stalled fabric
    task automatic t_queued_epochs();
        int epochs;
        epochs = (lines_cfg == SMALL_LINES) ? 3 : 6;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        for (int e = 0; e < epochs; e++) begin
            if (lines_cfg == SMALL_LINES) begin
                void'(line_write(7'(e), mem_line(300 + e), 3'd0));
                void'(line_write(7'(e + 1), mem_line(301 + e), 3'd0));
            end else begin
                for (int i = 0; i < 18; i++) begin
                    if (pick(3) == 0) void'(line_write(7'(pick(8)), mem_line(300 + pick(12)), 3'd0));
                    else void'(beat_write(7'(pick(8)), mem_line(300 + pick(12)) + 40'(16 * pick(4))));
                end
            end
            commit_epoch();
            for (int i = 0; i < 6; i++) void'(load(7'(8 + pick(8)), mem_line(300 + pick(12)), pick(4)));
            wait_reads("queued epoch reads");
            note($sformatf("epoch %0d committed, %0d lines held", e, held_lines()));
        end
        note("release the fabric while reading");
        k_f_awready = 50;
        k_f_blat_min = 3;
        k_f_blat_max = 20;
        f_hold_aw = 1'b0;
        for (int i = 0; i < 40; i++) begin
            void'(load(7'(8 + pick(8)), mem_line(300 + pick(12)), pick(4)));
            cycles(pick(6));
        end
        wait_reads("drain reads");
        wait_drained("queued epochs");
    endtask

    // Forwarding with several versions across IDs and epochs
    task automatic t_forward_versions();
        logic [39:0] x;
        x = mem_line(400);
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        note("epoch 1: X[7:0] = a under ID 1");
        void'(beat_strb(7'h01, x, 16'h00ff, {8{16'haaaa}}));
        commit_epoch();
        note("epoch 2: X[11:4] = b under ID 2, then Y");
        void'(beat_strb(7'h02, x, 16'h0ff0, {8{16'hbbbb}}));
        void'(store(7'h03, mem_line(401), 8, rand128(), 3'd0));
        commit_epoch();
        note("epoch 3 open: X[15:8] = c, Z, X[1:0] = d in a new line, X+16 = e merged");
        void'(beat_strb(7'h03, x, 16'hff00, {8{16'hcccc}}));
        void'(store(7'h07, mem_line(402), 8, rand128(), 3'd0));
        void'(beat_strb(7'h04, x, 16'h0003, {8{16'hdddd}}));
        void'(beat_strb(7'h04, x + 40'd16, 16'hffff, {8{16'heeee}}));
        wait_writes("versions");
        for (int i = 0; i < 6; i++) begin
            void'(load(7'(8 + i), x, i % 4));
            void'(load(7'h0f, x + 40'd16, 0));
        end
        wait_reads("forwarded reads");
        note("partial drain with reads in flight");
        k_f_awready = 20;
        k_f_blat_min = 10;
        k_f_blat_max = 30;
        f_hold_aw = 1'b0;
        for (int i = 0; i < 30; i++) begin
            void'(load(7'(8 + pick(4)), x + 40'(16 * pick(2)), pick(2)));
            cycles(pick(5));
        end
        wait_reads("reads during drain");
        note("discard epoch 3, reads see epoch 2");
        discard_epoch(16);
        void'(load(7'h08, x, 3));
        void'(load(7'h09, x, 0));
        wait_reads("after discard");
        wait_drained("forward");
        void'(load(7'h08, x, 3));
        wait_reads("final read");
    endtask

    // A drained line stays forwarded until its B returns
    task automatic t_free_after_b();
        logic [39:0] x;
        int guard;
        x = mem_line(450);
        strict_capacity = 1'b1;
        enter_lock(100, 2);
        k_f_blat_min = 150;
        k_f_blat_max = 150;
        note("commit X, hold its B at the fabric, read X after its W has left");
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), x + 40'(64 * i), 3'd0));
        commit_epoch();
        guard = 0;
        while (fw_bq.size() < 3 && guard < 1000) begin
            cycles(1);
            guard++;
        end
        if (fw_bq.size() < 3) tb_error("test setup: the fabric never took the three lines");
        note($sformatf("%0d lines wait for B at the fabric, reading them", fw_bq.size()));
        for (int i = 0; i < 3; i++) void'(load(7'(8 + i), x + 40'(64 * i), 3));
        k_f_rlat_min = 2;
        k_f_rlat_max = 4;
        wait_reads("reads before B");
        note($sformatf("refill: %0d new lines fit, the rest must wait for the B", lines_cfg - 3));
        for (int i = 0; i < lines_cfg; i++) void'(line_write(7'(i % 8), mem_line(460 + i), 3'd0));
        cycles(40);
        note($sformatf("%0d lines held by the model, %0d writes unanswered", held_lines(),
                       b_pend.size() + aw_q.size()));
        for (int i = 0; i < 3; i++) void'(load(7'(8 + i), x + 40'(64 * i), 3));
        for (int i = 0; i < lines_cfg && i < 16; i++) void'(load(7'(12 + i % 4), mem_line(460 + i), 3));
        wait_reads("reads of lines waiting for B after a refill");
        wait_writes("refill");
        commit_epoch();
        wait_drained("free after B");
    endtask

    // Read latency to the fabric with many lines held
    task automatic t_read_latency();
        int r;
        int held;
        longint worst;
        longint worst_match;
        held = (lines_cfg == SMALL_LINES) ? 6 : 200;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        note($sformatf("hold %0d committed lines, then read one at a time", held));
        for (int i = 0; i < held; i++) void'(beat_write(7'(i % 8), mem_line(3400 + i)));
        commit_epoch();
        worst = 0;
        worst_match = 0;
        for (int i = 0; i < 12; i++) begin
            r = load(7'(8 + i % 4), (i % 2 == 0) ? mem_line(3900 + i) : mem_line(3400 + i * 7 % held), 0);
            wait_reads("latency read");
            if (i % 2 == 0 && r_present_cycle[r] - r_accept[r] > worst) worst = r_present_cycle[r] - r_accept[r];
            if (i % 2 == 1 && r_present_cycle[r] - r_accept[r] > worst_match)
                worst_match = r_present_cycle[r] - r_accept[r];
        end
        note($sformatf("AR to the fabric after at most %0d cycles without a match, %0d with one", worst,
                       worst_match));
        if (worst > 4 || worst_match > 4)
            tb_error($sformatf("AR reached the fabric %0d cycles after it was taken, limit 4",
                               worst > worst_match ? worst : worst_match));
        f_hold_aw = 1'b0;
        wait_drained("read latency");
    endtask

    // A device write leaves after every older line's B
    task automatic t_device_write_order();
        int rounds;
        rounds = (lines_cfg == SMALL_LINES) ? 6 : 12;
        enter_lock(100, 2);
        k_f_blat_min = 10;
        k_f_blat_max = 40;
        k_f_awready = 60;
        note($sformatf("%0d rounds of DATA lines, GO device write, younger lines", rounds));
        for (int i = 0; i < rounds; i++) begin
            void'(line_write(7'h01, mem_line(500 + (i % 3)), 3'd0));
            void'(store(7'h02, mem_line(504) + 40'(8 * (i % 8)), 8, 128'(i), 3'd0));
            void'(dev_write(7'h3f, DEV_BASE + 40'(8 * (i % 4)), 64'(100 + i)));
            void'(store(7'h03, mem_line(505), 8, 128'(i), 3'd0));
            wait_writes("round");
            cycles(8);
            if (!gate_ckpt_req) tb_error("gate_ckpt_req low with a device write in the open epoch");
            commit_epoch();
        end
        wait_drained("device writes");
        if (dev_writes != rounds)
            tb_error($sformatf("device saw %0d writes, expected %0d", dev_writes, rounds));
    endtask

    // A held device read lets younger normal reads pass
    task automatic t_device_read_order();
        int rd;
        int rn;
        enter_lock(100, 2);
        k_f_rlat_min = 10;
        k_f_rlat_max = 30;
        note("store open, device read held, younger normal reads pass");
        void'(store(7'h01, mem_line(600), 8, rand128(), 3'd0));
        wait_writes("store");
        rd = dev_read(7'h3e, DEV_BASE + 40'h100);
        wait_accepted(rd);
        for (int i = 0; i < 8; i++) void'(load(7'(2 + i), mem_line(600 + i), 0));
        wait_normal_reads("younger reads");
        if (r_fab_seen[rd]) tb_error("device read issued while the open epoch held a store");
        cycles(10);
        if (!gate_ckpt_req) tb_error("gate_ckpt_req low while a device read waits on open lines");
        note("commit, the epoch drains, then the device read issues");
        commit_epoch();
        wait_reads("device read after commit");

        note("device read behind a normal read of the same ID, answered by a discard");
        k_f_rlat_min = 40;
        k_f_rlat_max = 40;
        rn = load(7'h09, mem_line(610), 3);
        void'(store(7'h01, mem_line(611), 8, rand128(), 3'd0));
        wait_writes("store");
        rd = dev_read(7'h09, DEV_BASE + 40'h108);
        wait_accepted(rd);
        cycles(2);
        discard_epoch(16);
        wait_reads("discard answer");
        if (r_done_cycle[rd] < r_done_cycle[rn])
            tb_error("device read answer overtook an older read of the same ID");

        note("device read held behind draining committed lines and an open line, then a discard");
        k_f_rlat_min = 2;
        k_f_rlat_max = 6;
        f_hold_aw = 1'b1;
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), mem_line(620 + i), 3'd0));
        commit_epoch();
        void'(store(7'h01, mem_line(625), 8, rand128(), 3'd0));
        wait_writes("open store");
        rd = dev_read(7'h3e, DEV_BASE + 40'h118);
        wait_accepted(rd);
        cycles(2);
        discard_epoch(16);
        cycles(20);
        f_hold_aw = 1'b0;
        wait_reads("device read discarded behind committed lines");

        note("open lines arrive while a device read waits for committed lines");
        f_hold_aw = 1'b1;
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), mem_line(630 + i), 3'd0));
        commit_epoch();
        rd = dev_read(7'h3e, DEV_BASE + 40'h120);
        wait_accepted(rd);
        void'(store(7'h01, mem_line(635), 8, rand128(), 3'd0));
        wait_writes("younger store");
        cycles(12);
        if (!gate_ckpt_req) tb_error("gate_ckpt_req low while a held device read waits on open lines");
        commit_epoch();
        f_hold_aw = 1'b0;
        wait_reads("device read after the younger store");

        note("log without room holds the device read");
        k_f_rlat_min = 2;
        k_f_rlat_max = 6;
        log_room = 1'b0;
        rd = dev_read(7'h3e, DEV_BASE + 40'h110);
        cycles(60);
        if (r_fab_seen[rd]) tb_error("device read issued while log_room was low");
        log_room = 1'b1;
        wait_reads("device read with room");
    endtask

    // A device read is held skew + 3 cycles in lock mode
    task automatic t_device_read_hold();
        int rd;
        int skews [0:2];
        skews[0] = 1;
        skews[1] = 7;
        skews[2] = 16;
        for (int s = 0; s < 3; s++) begin
            enter_lock(100, skews[s]);
            note($sformatf("skew %0d: device read on an empty gate", skews[s]));
            rd = dev_read(7'h3e, DEV_BASE + 40'h200);
            wait_reads("held device read");
            note($sformatf("skew %0d: device read held %0d cycles", skews[s], far_start - r_accept[rd]));
            note($sformatf("skew %0d: rollback inside the hold answers zero", skews[s]));
            rd = dev_read(7'h3e, DEV_BASE + 40'h208);
            wait_accepted(rd);
            cycles(skews[s] > 1 ? skews[s] - 1 : 0);
            discard_epoch(16);
            wait_reads("discarded device read");
            note($sformatf("skew %0d: device read taken during discard answers zero", skews[s]));
            gate_discard = 1'b1;
            cycles(1);
            rd = dev_read(7'h3e, DEV_BASE + 40'h210);
            wait_reads("device read in discard");
            gate_discard = 1'b0;
            exit_lock();
            cycles(4);
        end
    endtask

    // Discard state: writes dropped, reads served, device reads answered
    task automatic t_discard_state();
        int w;
        int r;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        note("epoch 1 committed behind a stalled fabric");
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), mem_line(700 + i), 3'd0));
        commit_epoch();
        note("epoch 2 open");
        void'(line_write(7'h04, mem_line(700), 3'd0));
        void'(beat_write(7'h05, mem_line(703)));
        wait_writes("epoch 2");
        note("discard state");
        gate_discard = 1'b1;
        cycles(2);
        void'(line_write(7'h01, mem_line(701), 3'd0));
        void'(store(7'h02, mem_line(704), 8, rand128(), 3'd0));
        void'(dev_write(7'h3f, DEV_BASE, 64'h77));
        w = new_write(7'h03, mem_line(705) + 40'd48, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        w_strb[w*BEATS_MAX] = 16'hffff;
        w_strb[w*BEATS_MAX+1] = 16'hffff;
        issue_write(w);
        for (int i = 0; i < 4; i++) void'(load(7'(8 + i), mem_line(700 + i), 3));
        void'(dev_read(7'h3e, DEV_BASE + 40'h300));
        r = new_read(7'h0c, mem_line(706), 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
        issue_read(r);
        wait_writes("discard writes");
        wait_reads("discard reads");
        f_hold_aw = 1'b0;
        cycles(20);
        gate_discard = 1'b0;
        note("epoch 3 after the discard");
        void'(line_write(7'h01, mem_line(702), 3'd0));
        commit_epoch();
        wait_drained("discard state");
        for (int i = 0; i < 6; i++) void'(load(7'(8 + i), mem_line(700 + i), 3));
        wait_reads("final reads");
        if (dev_writes != 0) tb_error("a dropped device write reached the device");
    endtask

    // After exit the gate takes no write until it is empty
    task automatic t_post_exit_drain();
        int rd;
        int w;
        longint held_before;
        int count;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        k_f_blat_min = 5;
        k_f_blat_max = 30;
        note("lines and a doorbell committed by the exit");
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), mem_line(800 + i), 3'd0));
        void'(dev_write(7'h3f, DEV_BASE + 40'h10, 64'hd00b));
        commit_epoch();
        exit_lock();
        note("writes, reads, a status read and an exclusive read during the drain");
        void'(store(7'h41, mem_line(810), 8, rand128(), 3'd0));
        void'(store(7'h01, mem_line(811), 8, rand128(), 3'd0));
        for (int i = 0; i < 4; i++) void'(load(7'(8 + i), mem_line(800 + i), 3));
        rd = dev_read(7'h7e, DEV_BASE + 40'h18);
        w = new_read(7'h02, mem_line(812), 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
        issue_read(w);
        cycles(60);
        if (r_fab_seen[rd]) tb_error("status read issued before the doorbell left");
        note("release the fabric");
        f_hold_aw = 1'b0;
        wait_writes("post-exit writes");
        wait_reads("post-exit reads");
        wait_drained("post-exit");

        note("entry while the gate still drains after an exit");
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        for (int i = 0; i < 2; i++) void'(line_write(7'(i), mem_line(820 + i), 3'd0));
        commit_epoch();
        exit_lock();
        cycles(5);
        enter_lock(100, 2);
        held_before = m_head;
        for (int i = 0; i < 2; i++) void'(line_write(7'(i), mem_line(830 + i), 3'd0));
        count = 0;
        while (writes_busy() && count < 200) begin
            cycles(1);
            count++;
        end
        if (writes_busy()) tb_error("entry waited for the gate to empty before taking writes");
        if (m_head != held_before) tb_error("test setup: old lines drained before the check");
        commit_epoch();
        f_hold_aw = 1'b0;
        wait_drained("re-entry");
        exit_lock();
        note("pass-through after the drain");
        w = store(7'h41, mem_line(840), 8, rand128(), 3'd0);
        void'(load(7'h42, mem_line(840), 0));
        wait_writes("pass-through");
        wait_reads("pass-through");
    endtask

    // Refusals in lock mode, and the same accesses passing in split mode
    task automatic t_refusals();
        int w;
        int r;
        logic [39:0] x;
        x = mem_line(900);
        for (int pass = 0; pass < 2; pass++) begin
            if (pass == 0) begin
                enter_lock(100, 2);
                note("lock mode: crossing, exclusive and device bursts are refused");
            end else begin
                note("split mode: the same accesses pass");
            end
            w = new_write(7'h01, x + 40'd48, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
            for (int b = 0; b < 2; b++) begin
                w_data[w*BEATS_MAX+b] = rand128();
                w_strb[w*BEATS_MAX+b] = 16'hffff;
            end
            issue_write(w);
            w = new_write(7'h02, x + 40'd16, 3, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
            for (int b = 0; b < 4; b++) begin
                w_data[w*BEATS_MAX+b] = rand128();
                w_strb[w*BEATS_MAX+b] = 16'hffff;
            end
            issue_write(w);
            w = new_write(7'h03, x, 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
            w_data[w*BEATS_MAX] = rand128();
            w_strb[w*BEATS_MAX] = 16'hffff;
            issue_write(w);
            if (pass == 0) begin
                w = new_write(7'h3f, DEV_BASE + 40'h20, 1, 3, `CPO_BURST_INCR, 1'b0, CACHE_DEVICE, 3'd0);
                w_strb[w*BEATS_MAX] = 16'h00ff;
                w_strb[w*BEATS_MAX+1] = 16'hff00;
                issue_write(w);
            end
            r = new_read(7'h04, x + 40'd48, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
            issue_read(r);
            r = new_read(7'h05, x, 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
            issue_read(r);
            if (pass == 0) begin
                r = new_read(7'h3e, DEV_BASE + 40'h20, 1, 3, `CPO_BURST_INCR, 1'b0, CACHE_DEVICE,
                             3'd0);
                issue_read(r);
            end
            wait_writes("refusal writes");
            wait_reads("refusal reads");
            if (pass == 0) begin
                note("bursts inside one line are taken: WRAP, FIXED and narrow INCR");
                w = new_write(7'h06, x + 40'd32, 3, 4, `CPO_BURST_WRAP, 1'b0, CACHE_NORMAL, 3'd0);
                for (int b = 0; b < 4; b++) begin
                    w_data[w*BEATS_MAX+b] = rand128();
                    w_strb[w*BEATS_MAX+b] = 16'hffff;
                end
                issue_write(w);
                w = new_write(7'h07, x + 40'd16, 1, 4, `CPO_BURST_FIXED, 1'b0, CACHE_NORMAL, 3'd0);
                for (int b = 0; b < 2; b++) begin
                    w_data[w*BEATS_MAX+b] = rand128();
                    w_strb[w*BEATS_MAX+b] = b == 0 ? 16'hffff : 16'h0f0f;
                end
                issue_write(w);
                w = new_write(7'h08, x + 40'd8, 3, 2, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
                for (int b = 0; b < 4; b++) begin
                    w_data[w*BEATS_MAX+b] = rand128();
                    w_strb[w*BEATS_MAX+b] = 16'h000f << (4 * ((2 + b) % 4));
                end
                issue_write(w);
                wait_writes("bursts in a line");
                void'(load(7'h09, x, 3));
                wait_reads("read line");
                commit_epoch();
                wait_drained("refusals");
                exit_lock();
            end
        end
        if (exp_prot_err != 7) tb_error($sformatf("model counted %0d refusals, expected 7", exp_prot_err));
    endtask

    // Watermark conversion and the checkpoint request
    // Reads around a fault that drops the lock while committed lines wait
    task automatic t_fault_reads();
        int r;
        logic [39:0] x;
        x = mem_line(960);
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        note("lines committed behind a stalled fabric");
        for (int i = 0; i < 3; i++) void'(line_write(7'(i), mem_line(950 + i), 3'd0));
        commit_epoch();

        note("a crossing read waits in the slice behind a normal read");
        k_f_arready = 0;
        void'(load(7'h02, mem_line(950), 0));
        r = new_read(7'h03, x + 40'd48, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        issue_read(r);
        wait_accepted(r);
        cycles(3);

        // Drop the lock a cycle after the discard rises, as the sequencer does at a fault
        note("fault: discard state with the lock off");
        gate_discard = 1'b1;
        cycles(1);
        lock_active = 1'b0;
        cycles(4);
        k_f_arready = 100;
        wait_reads("reads taken before the fault");

        note("crossing, exclusive and device-burst reads in fault mode, then a normal read");
        r = new_read(7'h01, x + 40'h30, 2, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        issue_read(r);
        r = new_read(7'h04, x + 40'd64, 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
        issue_read(r);
        r = new_read(7'h3e, DEV_BASE + 40'h40, 1, 3, `CPO_BURST_INCR, 1'b0, CACHE_DEVICE, 3'd0);
        issue_read(r);
        void'(load(7'h00, mem_line(951), 0));
        wait_reads("reads in fault mode");
        if (held_lines() == 0) tb_error("test setup: the lines drained during the fault");
        cycles(16);

        note("fault-clear release: the gate drains before it passes a crossing read");
        gate_discard = 1'b0;
        cycles(1);
        r = new_read(7'h05, x + 40'd48, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL, 3'd0);
        issue_read(r);
        void'(load(7'h06, mem_line(952), 0));
        cycles(30);
        if (r_kind[r] >= 0) tb_error("crossing read taken while the gate still drains");
        f_hold_aw = 1'b0;
        wait_reads("reads after the clear");
        wait_drained("fault clear");
        if (exp_prot_err != 4)
            tb_error($sformatf("model counted %0d refusals, expected 4", exp_prot_err));
    endtask

    task automatic t_watermark();
        int marks [0:2];
        int target;
        if (lines_cfg == SMALL_LINES) begin
            marks[0] = 25;
            marks[1] = 60;
            marks[2] = 100;
        end else begin
            marks[0] = 25;
            marks[1] = 50;
            marks[2] = 100;
        end
        for (int m = 0; m < 3; m++) begin
            enter_lock(marks[m], 2);
            target = wm_lines;
            note($sformatf("watermark %0d percent is %0d lines of %0d", marks[m], target, open_limit));
            for (int i = 0; i < target - 1; i++) void'(line_write(7'(i % 8), mem_line(1000 + i), 3'd0));
            wait_writes("below the watermark");
            cycles(8);
            if (gate_ckpt_req) tb_error($sformatf("gate_ckpt_req high at %0d open lines", target - 1));
            void'(line_write(7'h01, mem_line(1000 + target - 1), 3'd0));
            wait_writes("at the watermark");
            cycles(8);
            if (!gate_ckpt_req) tb_error($sformatf("gate_ckpt_req low at %0d open lines", target));
            commit_epoch();
            cycles(8);
            if (gate_ckpt_req) tb_error("gate_ckpt_req high after the commit");
            wait_drained("watermark");
            exit_lock();
        end
    endtask

    // Open limit, reserve and a full gate
    task automatic t_open_limit();
        int extra;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        note($sformatf("fill the open epoch to the limit of %0d lines", open_limit));
        for (int i = 0; i < open_limit; i++) void'(line_write(7'(i % 8), mem_line(1200 + i), 3'd0));
        wait_writes("open limit");
        cycles(8);
        if (!gate_ckpt_req) tb_error("gate_ckpt_req low at the open limit");
        note($sformatf("the reserve takes %0d more lines", lines_cfg - open_limit));
        for (int i = open_limit; i < lines_cfg; i++) void'(line_write(7'(i % 8), mem_line(1200 + i), 3'd0));
        wait_writes("reserve");
        note("one more line must wait");
        void'(line_write(7'h02, mem_line(1500), 3'd0));
        cycles(100);
        if (!writes_busy()) tb_error("gate took a write with every line in use");
        note("a discard frees the open epoch and drops the waiting write");
        discard_epoch(16);
        wait_writes("after discard");
        note("committed lines fill the gate, the drain makes room");
        for (int i = 0; i < lines_cfg - 2; i++) void'(line_write(7'(i % 8), mem_line(1200 + i), 3'd0));
        commit_epoch();
        for (int i = 0; i < 4; i++) void'(line_write(7'(i), mem_line(1600 + i), 3'd0));
        cycles(60);
        if (!writes_busy()) tb_error("gate took four lines with two free");
        k_f_blat_min = 2;
        k_f_blat_max = 10;
        f_hold_aw = 1'b0;
        wait_writes("after the drain");
        commit_epoch();
        wait_drained("open limit");
    endtask

    // Error responses from the fabric
    task automatic t_write_error();
        f_err_lo = mem_line(1100);
        f_err_hi = mem_line(1102) + 40'd63;
        enter_lock(100, 2);
        note("three drained lines get SLVERR, the drain goes on");
        for (int i = 0; i < 6; i++) void'(line_write(7'(i), mem_line(1098 + i), 3'd0));
        commit_epoch();
        for (int i = 0; i < 3; i++) void'(beat_write(7'(i), mem_line(1104 + i)));
        commit_epoch();
        wait_drained("write errors");
        exit_lock();
        note("a pass-through write passes its SLVERR to the core");
        void'(store(7'h03, mem_line(1101), 8, rand128(), 3'd0));
        wait_writes("pass-through error");
    endtask

    // Queue one epoch of lines or single-beat stores
    function automatic void queue_epoch(input int first, input int count, input bit single);
        for (int i = 0; i < count; i++) begin
            if (single) void'(beat_write(7'(i % 8), mem_line(first + i)));
            else void'(line_write(7'(i % 8), mem_line(first + i), 3'd0));
        end
    endfunction

    // Count cycles in which the gate stalls an offered beat, from the current cycle on
    int aw_waits = 0;

    task automatic measure_intake(output int stalls, output int first_aw_wait);
        bit started;
        bit aw_seen;
        int guard;
        stalls = 0;
        first_aw_wait = 0;
        started = 1'b0;
        aw_seen = 1'b0;
        guard = 0;
        while ((aw_q.size() != 0 || w_q.size() != 0 || cur_aw >= 0) && guard < WAIT_LIMIT) begin
            if (!aw_seen && s_axi_awvalid) begin
                aw_seen = 1'b1;
                if (!s_axi_awready) first_aw_wait++;
            end
            if (held_lines() < lines_cfg - 1) begin
                if (started && s_axi_wvalid && !s_axi_wready) stalls++;
                if (started && s_axi_awvalid && !s_axi_awready) aw_waits++;
            end
            if (s_axi_wvalid && s_axi_wready) started = 1'b1;
            @(negedge clk);
            guard++;
        end
    endtask

    // One beat a cycle in and out, no bubble at an epoch change
    task automatic t_throughput_common(input bit single);
        int per_epoch;
        int beats_per_line;
        int stalls;
        int aw_wait;
        int total_stalls;
        int gaps;
        int target_beats;
        int base_beats;
        int cycles_used;
        bit started;
        bit committed;
        int guard;
        int commit_margin;
        longint commit_cycle;
        bit in_started;
        beats_per_line = single ? 1 : 4;
        per_epoch = (lines_cfg == SMALL_LINES) ? 2 : (single ? 48 : 32);
        default_knobs();
        k_f_blat_min = 2;
        k_f_blat_max = 2;
        k_f_rlat_min = 2;
        k_f_rlat_max = 3;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        f_hold_w = 1'b1;
        total_stalls = 0;
        aw_waits = 0;
        max_b_latency = 0;
        note($sformatf("intake: three epochs of %0d %0s, commits in the cycle before the next epoch",
                       per_epoch, single ? "single-beat stores" : "full lines"));
        queue_epoch(2000, per_epoch, single);
        cycles(1);
        for (int e = 0; e < 3; e++) begin
            measure_intake(stalls, aw_wait);
            total_stalls += stalls;
            if (e > 0 && aw_wait != 0) tb_error("first AW after a commit was not taken at once");
            wait_writes("epoch intake");
            epoch_commit = 1'b1;
            if (e < 2) queue_epoch(2000 + (e + 1) * per_epoch, per_epoch, single);
            @(negedge clk);
            epoch_commit = 1'b0;
        end
        note($sformatf("intake: %0d W beats stalled, %0d cycles of an AW waiting, B latency at most %0d",
                       total_stalls, aw_waits, max_b_latency));
        if (total_stalls != 0) tb_error($sformatf("gate stalled %0d offered beats", total_stalls));

        note("drain: release the fabric and stream a fourth epoch at the same time");
        base_beats = fab_w_beats;
        target_beats = 4 * per_epoch * beats_per_line;
        queue_epoch(2000 + 3 * per_epoch, per_epoch, single);
        f_hold_aw = 1'b0;
        f_hold_w = 1'b0;
        started = 1'b0;
        committed = 1'b0;
        gaps = 0;
        cycles_used = 0;
        guard = 0;
        commit_margin = 0;
        stalls = 0;
        in_started = 1'b0;
        while (fab_w_beats - base_beats < target_beats && guard < WAIT_LIMIT) begin
            @(negedge clk);
            guard++;
            if (fab_w_beats - base_beats >= target_beats) break;
            if (!committed && !writes_busy()) begin
                epoch_commit = 1'b1;
                commit_margin = 3 * per_epoch * beats_per_line - (fab_w_beats - base_beats);
                commit_cycle = now;
                committed = 1'b1;
            end else begin
                epoch_commit = 1'b0;
            end
            if (held_lines() < lines_cfg - 1 && writes_busy() && in_started) begin
                if (s_axi_wvalid && !s_axi_wready) stalls++;
            end
            if (s_axi_wvalid && s_axi_wready) in_started = 1'b1;
            if (started) begin
                cycles_used++;
                if (!(m_axi_wvalid && m_axi_wready)) gaps++;
            end
            if (m_axi_wvalid && m_axi_wready) started = 1'b1;
        end
        epoch_commit = 1'b0;
        note($sformatf("drain: %0d beats in %0d cycles, %0d gaps, intake stalls %0d, commit with %0d beats to spare",
                       target_beats, cycles_used, gaps, stalls, commit_margin));
        if (commit_margin < 4) tb_error("test setup: the fourth epoch committed too late to measure");
        if (gaps != 0) tb_error($sformatf("drain left %0d idle cycles across epochs", gaps));
        if (stalls != 0) tb_error($sformatf("gate stalled %0d beats while draining", stalls));
        wait_drained("throughput");

        note("idle drain: the AW of a new commit appears within 6 cycles");
        void'(line_write(7'h01, mem_line(2600), 3'd0));
        wait_writes("idle drain");
        epoch_commit = 1'b1;
        commit_cycle = now;
        cycles(1);
        epoch_commit = 1'b0;
        guard = 0;
        while (!m_axi_awvalid && guard < 100) begin
            cycles(1);
            guard++;
        end
        note($sformatf("first AW %0d cycles after the commit", guard + 1));
        if (guard + 1 > 6) tb_error($sformatf("first AW %0d cycles after the commit", guard + 1));
        wait_drained("idle drain");
        if (max_b_latency > 4)
            tb_error($sformatf("B came %0d cycles after the last W beat", max_b_latency));
    endtask

    task automatic t_throughput();
        t_throughput_common(1'b0);
    endtask

    // Single-beat lines and forwarded reads share the arrays
    task automatic t_stream_forward();
        int gaps;
        int base_beats;
        int target;
        int per_epoch;
        int guard;
        bit started;
        int restart_gaps;
        int r;
        logic [39:0] hot;
        per_epoch = (lines_cfg == SMALL_LINES) ? 2 : 48;
        hot = mem_line(2950);
        default_knobs();
        k_f_blat_min = 2;
        k_f_blat_max = 2;
        k_f_rlat_min = 2;
        k_f_rlat_max = 4;
        enter_lock(100, 2);
        f_hold_aw = 1'b1;
        f_hold_w = 1'b1;
        note("three epochs of single-beat stores, every sixth to one hot address");
        for (int e = 0; e < 3; e++) begin
            for (int i = 0; i < per_epoch; i++) begin
                if (i % 6 == 5 || per_epoch == 2 && i == 1)
                    void'(store(7'(i % 8), hot + 40'(8 * (e % 2)), 8, rand128(), 3'd0));
                else
                    void'(beat_write(7'(i % 8), mem_line(2700 + e * per_epoch + i)));
            end
            commit_epoch();
        end
        note("release the fabric, stream a fourth epoch and read the hot line every third cycle");
        base_beats = fab_w_beats;
        target = held_lines();
        for (int i = 0; i < per_epoch; i++) void'(beat_write(7'(i % 8), mem_line(2860 + i)));
        f_hold_aw = 1'b0;
        f_hold_w = 1'b0;
        gaps = 0;
        restart_gaps = 0;
        guard = 0;
        started = 1'b0;
        while (fab_w_beats - base_beats < target && guard < WAIT_LIMIT) begin
            @(negedge clk);
            guard++;
            if (fab_w_beats - base_beats >= target) break;
            if (guard % 3 == 0 && r_pend.size() < 16) void'(load(7'(8 + guard % 8), hot, 0));
            if (started && fab_w_beats - base_beats >= 8 && !(m_axi_wvalid && m_axi_wready)) begin
                if (gaps == 0)
                    note($sformatf("first idle drain cycle after %0d of %0d beats, %0d reads pending",
                                   fab_w_beats - base_beats, target, r_pend.size()));
                gaps++;
            end
            if (started && fab_w_beats - base_beats < 8 && !(m_axi_wvalid && m_axi_wready))
                restart_gaps++;
            if (m_axi_wvalid && m_axi_wready) started = 1'b1;
        end
        note($sformatf("%0d idle cycles while the drain restarted after backpressure", restart_gaps));
        note($sformatf("%0d single-beat lines drained with %0d idle cycles", target, gaps));
        if (gaps != 0) tb_error($sformatf("drain left %0d idle cycles with forwarded reads", gaps));
        wait_reads("hot reads");
        note("hot reads done");
        commit_epoch();
        wait_drained("stream forward");
        note($sformatf("drained, gate_empty %0d", gate_empty));
        r = load(7'h08, mem_line(2950), 0);
        wait_reads("read after the drain");
        note($sformatf("a read after the drain reached the fabric after %0d cycles",
                       r_present_cycle[r] - r_accept[r]));
        if (r_present_cycle[r] - r_accept[r] > 4)
            tb_error($sformatf("read after the drain reached the fabric after %0d cycles, limit 4",
                               r_present_cycle[r] - r_accept[r]));
    endtask

    // Reset in mid-traffic and transfers in the first cycle after reset
    task automatic t_reset_traffic();
        int w0;
        int r0;
        random_knobs();
        k_f_awready = 60;
        enter_lock(100, 2);
        note("traffic in lock mode with committed and open lines");
        for (int i = 0; i < 40; i++) begin
            if (open_lines() + w_q.size() >= lines_cfg / 2) commit_epoch();
            if (pick(2) == 0) void'(beat_write(7'(pick(8)), mem_line(3000 + pick(16))));
            else void'(load(7'(8 + pick(8)), mem_line(3000 + pick(16)), pick(4)));
        end
        cycles(10 + pick(20));
        note("reset in mid-traffic, valids held during reset");
        drive_in_reset = 1'b1;
        rst_n = 1'b0;
        cycles(3);
        lock_active = 1'b0;
        gate_discard = 1'b0;
        epoch_commit = 1'b0;
        cfg_load = 1'b0;
        clear_state();
        default_knobs();
        w0 = store(7'h05, mem_line(3100), 8, rand128(), 3'd0);
        r0 = load(7'h06, mem_line(3101), 0);
        cycles(3);
        rst_n = 1'b1;
        cycles(2);
        drive_in_reset = 1'b0;
        if (!w_aw_acc[w0]) tb_error("AW offered in cycle 0 was not taken in cycle 1");
        if (r_kind[r0] < 0) tb_error("AR offered in cycle 0 was not taken in cycle 1");
        wait_writes("after reset");
        wait_reads("after reset");
        note("split and lock traffic after reset");
        for (int i = 0; i < 20; i++) void'(beat_write(7'(pick(8)), mem_line(3000 + pick(16))));
        wait_writes("split after reset");
        enter_lock(75, 4);
        for (int i = 0; i < 20; i++) begin
            if (open_lines() + w_q.size() >= lines_cfg / 2) commit_epoch();
            void'(beat_write(7'(pick(8)), mem_line(3000 + pick(16))));
        end
        void'(load(7'h09, mem_line(3000), 3));
        commit_epoch();
        wait_reads("lock after reset");
    endtask

    // Random traffic across modes, epochs, discards and device accesses
    task automatic t_random();
        int phases;
        int ops;
        int op;
        int dev_rd;
        int budget;
        logic [6:0] id;
        logic [39:0] addr;
        int w;
        int r;
        phases = 5;
        ops = (lines_cfg == SMALL_LINES) ? 120 : 250;
        dev_rd = -1;
        for (int p = 0; p < phases; p++) begin
            random_knobs();
            note($sformatf("phase %0d: split traffic", p));
            for (int i = 0; i < 40; i++) begin
                id = {1'(pick(2)), 6'(pick(8))};
                addr = mem_line(3200 + pick(24)) + 40'(16 * pick(4));
                if (pick(2) == 0) void'(beat_write(id, addr));
                else void'(load(id, addr, 0));
                cycles(pick(3));
            end
            wait_writes("split phase");
            wait_reads("split phase");
            enter_lock(25 + pick(76), 1 + pick(16));
            note($sformatf("phase %0d: lock, watermark %0d lines, skew %0d", p, wm_lines, cfg_skew));
            budget = (lines_cfg == SMALL_LINES) ? 4 : 60;
            for (int i = 0; i < ops; i++) begin
                id = 7'(pick(8));
                addr = mem_line(3200 + pick(pick(2) == 0 ? 4 : 24)) + 40'(16 * pick(4));
                op = pick(100);
                if (open_lines() + w_q.size() >= budget || op < 4) begin
                    if (pick(5) == 0) begin
                        wait_writes("before discard");
                        discard_epoch(16 + pick(16));
                    end else begin
                        commit_epoch();
                    end
                end else if (op < 30) begin
                    void'(beat_write(id, addr));
                end else if (op < 42) begin
                    void'(line_write(id, addr, 3'(pick(2))));
                end else if (op < 52) begin
                    void'(store(id, addr + 40'(8 * pick(2)), 8, rand128(), 3'd0));
                end else if (op < 55) begin
                    void'(dev_write(7'h3f, DEV_BASE + 40'(8 * pick(4)), 64'(i)));
                end else if (op < 58) begin
                    if (dev_rd < 0 || !r_busy[dev_rd]) dev_rd = dev_read(7'h3e, DEV_BASE + 40'h400);
                end else if (op < 60) begin
                    w = new_write(id, {addr[39:6], 6'd48}, 1, 4, `CPO_BURST_INCR, 1'b0, CACHE_NORMAL,
                                  3'd0);
                    w_strb[w*BEATS_MAX] = 16'hffff;
                    w_strb[w*BEATS_MAX+1] = 16'hffff;
                    issue_write(w);
                end else if (op < 62) begin
                    r = new_read(id, addr, 0, 4, `CPO_BURST_INCR, 1'b1, CACHE_NORMAL, 3'd0);
                    issue_read(r);
                end else begin
                    void'(load(7'(8 + pick(8)), addr, pick(4)));
                end
                cycles(pick(3));
                while (r_pend.size() + ar_q.size() > 48) cycles(1);
                if (i % 50 == 49) note($sformatf("%0d lock operations, %0d lines held", i + 1,
                                                 held_lines()));
            end
            commit_epoch();
            wait_reads("lock phase");
            if (pick(2) == 0) wait_drained("before exit");
            exit_lock();
            note($sformatf("phase %0d: exit with %0d lines held", p, held_lines()));
            for (int i = 0; i < 4; i++) void'(load(7'(pick(8)), mem_line(3200 + pick(24)), pick(4)));
            wait_reads("post-exit reads");
            wait_drained("post-exit");
        end
    endtask

    // Test selection
    initial begin
        string base;
        int seed;
        int suffix_at;
        if (!$value$plusargs("TEST=%s", test_name)) test_name = "merge_youngest_256";
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        if ($value$plusargs("TRACE_LINE=%h", trace_line)) $display("tracing line %h", trace_line);
        if ($value$plusargs("TRACE_RID=%h", trace_rid)) $display("tracing read id %h", trace_rid);
        suffix_at = -1;
        for (int i = test_name.len() - 1; i > 0; i--) begin
            if (suffix_at < 0 && test_name.substr(i, i) == "_") suffix_at = i;
        end
        base = test_name.substr(0, suffix_at - 1);
        if (test_name.substr(suffix_at + 1, test_name.len() - 1) == "8") begin
            use_small = 1'b1;
            lines_cfg = SMALL_LINES;
        end else begin
            use_small = 1'b0;
            lines_cfg = BIG_LINES;
        end
        open_limit = (lines_cfg * 11) / 16;
        rng_core = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'd7919);
        rng_fab = 64'hC2B2_AE3D_27D4_EB4F ^ (64'(seed) * 64'd104729);
        rng_test = 64'h1656_67B1_9E37_79F9 ^ (64'(seed) * 64'd1299709);
        for (int i = 0; i < MEM_BYTES; i++) begin
            fab_mem[i] = init_byte(i);
            m_exp[i] = fab_mem[i];
            unsettled[i] = 0;
            fin_amb[i] = 1'b0;
        end
        note($sformatf("start, LINES %0d, seed %0d", lines_cfg, seed));
        rst_n = 1'b0;
        cycles(5);
        rst_n = 1'b1;
        cycles(2);
        // Icarus mis-compares strings in a case statement, so the selection uses if.
        if (base == "passthrough") t_passthrough();
        else if (base == "merge_youngest") t_merge_youngest();
        else if (base == "cross_id_order") t_cross_id_order();
        else if (base == "commit_discard") t_commit_discard();
        else if (base == "queued_epochs") t_queued_epochs();
        else if (base == "forward_versions") t_forward_versions();
        else if (base == "free_after_b") t_free_after_b();
        else if (base == "read_latency") t_read_latency();
        else if (base == "device_write_order") t_device_write_order();
        else if (base == "device_read_order") t_device_read_order();
        else if (base == "device_read_hold") t_device_read_hold();
        else if (base == "discard_state") t_discard_state();
        else if (base == "post_exit_drain") t_post_exit_drain();
        else if (base == "refusals") t_refusals();
        else if (base == "fault_reads") t_fault_reads();
        else if (base == "watermark") t_watermark();
        else if (base == "open_limit") t_open_limit();
        else if (base == "write_error") t_write_error();
        else if (base == "throughput") t_throughput();
        else if (base == "stream_forward") t_stream_forward();
        else if (base == "reset_traffic") t_reset_traffic();
        else if (base == "random") t_random();
        else tb_error($sformatf("unknown test %s", test_name));
        finish_test();
    end

    // Stop a run that no longer progresses
    always @(posedge clk) begin
        if (now > 4000000 && !test_done) begin
            $display("FAIL %s: cycle limit reached, first error: %s", test_name, first_error);
            $finish;
        end
    end
