// Checkpoint and restore

`include "cpo_defs.vh"

module cpo_ckpt #(
    parameter IMG_WORDS = `CPO_IMG_MAX
) (
    input wire clk,
    input wire rst_n,
    input wire lock_active,
    input wire [`CPO_RET_SLOTS-1:0] pri_ret_valid,
    input wire [`CPO_INTERVAL_W-1:0] cfg_interval,
    input wire [`CPO_TMO_LOG_W-1:0] cfg_idle_log,
    input wire [`CPO_IMG_W-1:0] cfg_img_words,
    input wire [`CPO_RETRY_W-1:0] cfg_retry_limit,
    input wire gate_ckpt_req,
    input wire gate_open_busy,
    input wire log_ckpt_req,
    input wire log_replaying,
    output wire ckpt_req,
    input wire ckpt_start,
    output wire ckpt_done,
    output wire ckpt_match,
    output wire [`CPO_IMG_W-1:0] ckpt_fail_word,
    output wire epoch_commit,
    input wire ckpt_restore,
    output wire ckpt_restore_done,
    input wire rb_start,
    input wire ckpt_abort,
    output wire retry_exceeded,
    output wire restore_busy,
    input wire img_we,
    // The image index never reaches the top bit, which only counts 512 words.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CPO_IMG_W-1:0] img_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`CPO_ST_DATA_W-1:0] img_wdata,
    output wire [1:0] ck_st_valid,
    input wire [1:0] ck_st_ready,
    output wire [1:0] ck_st_write,
    output wire [2*`CPO_ST_ADDR_W-1:0] ck_st_addr,
    output wire [2*`CPO_ST_DATA_W-1:0] ck_st_wdata,
    input wire [1:0] ck_st_rvalid,
    input wire [2*`CPO_ST_DATA_W-1:0] ck_st_rdata
);

    localparam DW = `CPO_ST_DATA_W;
    localparam SW = `CPO_ST_ADDR_W;
    localparam IW = `CPO_IMG_W;
    localparam WORD_W = $clog2(IMG_WORDS);
    localparam RAM_AW = WORD_W + 1;
    localparam [IW-1:0] IW_ONE = 1;

    // Response buffers per core
    // Eight entries cover the worst loop of a 4-cycle response, the buffer and the pop.
    localparam BUF_DEPTH = 8;
    localparam LEVEL_W = $clog2(BUF_DEPTH + 1);
    localparam [LEVEL_W-1:0] BUF_FULL = BUF_DEPTH;

    // Cycles after the last accepted read by which every in-contract response has arrived
    localparam RESPONSE_WAIT = 4;
    localparam QUIET_W = 3;
    localparam [QUIET_W-1:0] QUIET_DONE = RESPONSE_WAIT;

    // Trigger counters
    localparam RET_COUNT_W = $clog2(`CPO_RET_SLOTS + 1);
    localparam IDLE_W = `CPO_IDLE_LOG_MAX + 1;
    localparam IDLE_PAD_W = 1 << `CPO_TMO_LOG_W;
    localparam RETRY_COUNT_W = `CPO_RETRY_W + 1;
    localparam [RETRY_COUNT_W-1:0] RETRY_SAT = {1'b1, {`CPO_RETRY_W{1'b0}}};

    // Triggers stay masked this many cycles after a checkpoint or restore ends
    // The gate and log lower their level requests one or two cycles after a commit.
    localparam HOLDOFF = 4;
    localparam HOLD_W = 3;
    localparam [HOLD_W-1:0] HOLD_START = HOLDOFF;

    // Transfer states
    localparam STATE_W = 2;
    localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
    localparam [STATE_W-1:0] STATE_COMPARE = 2'd1;
    localparam [STATE_W-1:0] STATE_SETTLE = 2'd2;
    localparam [STATE_W-1:0] STATE_RESTORE = 2'd3;

    // Triggers
    reg [RET_COUNT_W-1:0] ret_count_reg;
    reg [`CPO_INTERVAL_W-1:0] interval_count_reg;
    reg [`CPO_INTERVAL_W-1:0] interval_count_next;
    reg interval_hit_reg;
    reg [IDLE_W-1:0] idle_count_reg;
    reg [IDLE_W-1:0] idle_count_next;
    reg pending_reg;
    reg pending_next;
    reg busy_reg;
    reg busy_next;
    reg [HOLD_W-1:0] holdoff_reg;
    reg [HOLD_W-1:0] holdoff_next;

    // Image and retries
    reg active_reg;
    reg [RETRY_COUNT_W-1:0] retry_count_reg;
    reg [RETRY_COUNT_W-1:0] retry_count_next;
    reg retry_exceeded_reg;

    // Transfer control
    reg [STATE_W-1:0] state_reg;
    reg [STATE_W-1:0] state_next;
    reg [IW-1:0] last_index_reg;
    reg [IW-1:0] last_index_next;

    // Compare path
    reg [IW-1:0] issue_index_reg[0:1];
    reg [IW-1:0] issue_index_next[0:1];
    reg [1:0] issue_open_reg;
    reg [1:0] issue_open_next;
    reg [1:0] stuck_reg;
    reg [QUIET_W-1:0] quiet_reg;
    reg [QUIET_W-1:0] quiet_next;
    reg forget_reg;
    reg [LEVEL_W-1:0] inflight_reg[0:1];
    reg [LEVEL_W-1:0] inflight_next[0:1];
    reg [IW-1:0] pair_index_reg;
    reg [IW-1:0] pair_index_next;
    reg pair_valid_reg;
    reg [DW-1:0] pair_pri_reg;
    reg [DW-1:0] pair_chk_reg;
    reg [IW-1:0] pair_word_reg;
    reg done_reg;
    reg done_next;
    reg match_reg;
    reg match_next;
    reg [IW-1:0] fail_word_reg;
    reg [IW-1:0] fail_word_next;
    reg commit_wait_reg;

    // Restore path
    reg [IW-1:0] read_index_reg;
    reg [IW-1:0] read_index_next;
    reg read_open_reg;
    reg read_open_next;
    reg out_valid_reg;
    reg out_valid_next;
    reg [IW-1:0] out_index_reg;
    reg [IW-1:0] out_index_next;
    reg [1:0] out_pending_reg;
    reg [1:0] out_pending_next;
    reg restore_done_reg;
    reg restore_done_next;
    reg restore_pending_reg;
    reg restore_pending_next;

    reg [RET_COUNT_W-1:0] ret_count;
    wire interval_hit;
    wire [IDLE_PAD_W-1:0] idle_padded;
    wire idle_reached;
    wire idle_full;
    wire trigger;
    wire trigger_open;
    wire cancel;
    wire commit_now;

    wire [1:0] buf_in_valid;
    wire [1:0] buf_out_valid;
    wire [2*DW-1:0] buf_out_data;
    reg [1:0] buf_pop;

    // Credits keep each buffer from filling, so its ready goes to the bound checker alone.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [1:0] buf_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2*LEVEL_W-1:0] buf_level;
    wire [1:0] response_owed;
    reg [1:0] read_valid;
    wire [1:0] read_accept;
    wire pair_equal;

    wire [1:0] write_accept;
    wire [1:0] write_left;
    wire word_done;
    reg ram_read;

    wire ram_en;
    wire ram_we;
    wire [RAM_AW-1:0] ram_addr;
    wire [DW-1:0] ram_wdata;
    wire [DW-1:0] ram_rdata;
    wire compare_write;

    integer core;
    integer slot;

    // Count retired slots of the primary
    always @* begin
        ret_count = {RET_COUNT_W{1'b0}};
        for (slot = 0; slot < `CPO_RET_SLOTS; slot = slot + 1) begin
            ret_count = ret_count + {{(RET_COUNT_W - 1) {1'b0}}, pri_ret_valid[slot]};
        end
    end

    // Commit the cycle after a match unless a rollback or fault starts then
    // The sequencer can still roll back on a comparator mismatch flagged with ckpt_done,
    // and its rb_start pulse the next cycle must find the epoch and image unchanged.
    assign cancel = rb_start || ckpt_abort;
    assign commit_now = commit_wait_reg && !cancel;
    assign interval_hit = (interval_count_reg >= cfg_interval);

    always @* begin
        interval_count_next = interval_count_reg;
        if (!lock_active || commit_now || rb_start) begin
            interval_count_next = {`CPO_INTERVAL_W{1'b0}};
        end else if (!interval_hit_reg) begin
            interval_count_next = interval_count_reg +
                {{(`CPO_INTERVAL_W - RET_COUNT_W) {1'b0}}, ret_count_reg};
        end
    end

    // Count cycles with nothing retired
    assign idle_padded = {{(IDLE_PAD_W - IDLE_W) {1'b0}}, idle_count_reg};
    assign idle_reached = idle_padded[cfg_idle_log];
    assign idle_full = idle_count_reg[IDLE_W-1];

    always @* begin
        idle_count_next = idle_count_reg;
        if (!lock_active || commit_now || rb_start || (ret_count_reg != {RET_COUNT_W{1'b0}})) begin
            idle_count_next = {IDLE_W{1'b0}};
        end else if (!idle_reached && !idle_full) begin
            idle_count_next = idle_count_reg + 1'b1;
        end
    end

    // Collect triggers into one pending request
    assign trigger = log_ckpt_req || interval_hit_reg || gate_ckpt_req ||
        (idle_reached && gate_open_busy);
    assign trigger_open = !busy_reg && (holdoff_reg == {HOLD_W{1'b0}});

    always @* begin
        pending_next = pending_reg;
        busy_next = busy_reg;
        holdoff_next = holdoff_reg;
        if (holdoff_reg != {HOLD_W{1'b0}}) begin
            holdoff_next = holdoff_reg - 1'b1;
        end
        if (ckpt_start || ckpt_restore || rb_start) begin
            busy_next = 1'b1;
        end else if (commit_now || restore_done_reg) begin
            busy_next = 1'b0;
            holdoff_next = HOLD_START;
        end
        if (ckpt_start || rb_start) begin
            pending_next = 1'b0;
        end else if (trigger && trigger_open) begin
            pending_next = 1'b1;
        end
        if (!lock_active) begin
            pending_next = 1'b0;
            busy_next = 1'b0;
            holdoff_next = {HOLD_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            ret_count_reg <= {RET_COUNT_W{1'b0}};
            interval_count_reg <= {`CPO_INTERVAL_W{1'b0}};
            interval_hit_reg <= 1'b0;
            idle_count_reg <= {IDLE_W{1'b0}};
            pending_reg <= 1'b0;
            busy_reg <= 1'b0;
            holdoff_reg <= {HOLD_W{1'b0}};
        end else begin
            ret_count_reg <= lock_active ? ret_count : {RET_COUNT_W{1'b0}};
            interval_count_reg <= interval_count_next;
            interval_hit_reg <= lock_active && !commit_now && !rb_start && interval_hit;
            idle_count_reg <= idle_count_next;
            pending_reg <= pending_next;
            busy_reg <= busy_next;
            holdoff_reg <= holdoff_next;
        end
    end

    // Hold the request off while replay entries remain
    assign ckpt_req = pending_reg && lock_active && !log_replaying;

    // Count rollbacks since the last commit
    always @* begin
        retry_count_next = retry_count_reg;
        if (!lock_active || commit_now) begin
            retry_count_next = {RETRY_COUNT_W{1'b0}};
        end else if (rb_start && (retry_count_reg != RETRY_SAT)) begin
            retry_count_next = retry_count_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            retry_count_reg <= {RETRY_COUNT_W{1'b0}};
            retry_exceeded_reg <= 1'b0;
        end else begin
            retry_count_reg <= retry_count_next;
            retry_exceeded_reg <= (retry_count_next > {1'b0, cfg_retry_limit});
        end
    end

    // Track the active image half
    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
        end else if (img_we) begin
            active_reg <= 1'b0;
        end else if (commit_now) begin
            active_reg <= !active_reg;
        end
    end

    // Buffer each core's read responses until its partner's arrives
    // A response is taken only while a read of this unit is still unanswered. A core that
    // answers after its reads were forgotten on a fault must not fill the next compare.
    genvar side;
    generate
        for (side = 0; side < 2; side = side + 1) begin : g_buf
            assign response_owed[side] = (inflight_reg[side] != buf_level[side*LEVEL_W+:LEVEL_W]);
            assign buf_in_valid[side] = ck_st_rvalid[side] && response_owed[side] &&
                ((state_reg == STATE_COMPARE) || (state_reg == STATE_SETTLE));

            cpo_fifo #(
                .WIDTH(DW),
                .DEPTH(BUF_DEPTH)
            ) u_buf (
                .clk(clk),
                .rst_n(rst_n),
                .in_valid(buf_in_valid[side]),
                .in_ready(buf_in_ready[side]),
                .in_data(ck_st_rdata[side*DW+:DW]),
                .out_valid(buf_out_valid[side]),
                .out_ready(buf_pop[side]),
                .out_data(buf_out_data[side*DW+:DW]),
                .level(buf_level[side*LEVEL_W+:LEVEL_W])
            );
        end
    endgenerate

    // Issue reads within each core's buffer credit
    // A request left waiting for ready is kept up until taken, even after a mismatch.
    always @* begin
        for (core = 0; core < 2; core = core + 1) begin
            read_valid[core] = stuck_reg[core] ||
                ((state_reg == STATE_COMPARE) && issue_open_reg[core] &&
                 (inflight_reg[core] != BUF_FULL));
        end
    end

    assign read_accept = read_valid & ck_st_ready;

    // Count cycles since the last accepted read
    always @* begin
        if (read_accept != 2'b00) begin
            quiet_next = {QUIET_W{1'b0}};
        end else if (quiet_reg != QUIET_DONE) begin
            quiet_next = quiet_reg + 1'b1;
        end else begin
            quiet_next = quiet_reg;
        end
    end

    // Pair the responses, or drop them after a mismatch
    always @* begin
        buf_pop = 2'b00;
        if (state_reg == STATE_COMPARE) begin
            buf_pop = {2{&buf_out_valid}};
        end else if (state_reg == STATE_SETTLE) begin
            buf_pop = buf_out_valid;
        end
    end

    // Compare the registered pair
    assign pair_equal = (pair_pri_reg == pair_chk_reg);
    assign compare_write = pair_valid_reg && (state_reg == STATE_COMPARE);

    // Write each word to both cores on restore
    assign write_accept = (out_valid_reg ? out_pending_reg : 2'b00) & ck_st_ready;
    assign write_left = out_pending_reg & ~write_accept;
    assign word_done = out_valid_reg && (write_left == 2'b00);

    always @* begin
        state_next = state_reg;
        last_index_next = last_index_reg;
        for (core = 0; core < 2; core = core + 1) begin
            issue_index_next[core] = issue_index_reg[core];
            inflight_next[core] = inflight_reg[core] +
                {{(LEVEL_W - 1) {1'b0}}, read_accept[core]} -
                {{(LEVEL_W - 1) {1'b0}}, buf_pop[core]};
            issue_open_next[core] = issue_open_reg[core];
            if (read_accept[core]) begin
                issue_index_next[core] = issue_index_reg[core] + 1'b1;
                issue_open_next[core]  = (issue_index_reg[core] != last_index_reg);
            end
        end
        pair_index_next = pair_index_reg;
        if ((state_reg == STATE_COMPARE) && (&buf_out_valid)) begin
            pair_index_next = pair_index_reg + 1'b1;
        end
        done_next = 1'b0;
        match_next = match_reg;
        fail_word_next = fail_word_reg;
        read_index_next = read_index_reg;
        read_open_next = read_open_reg;
        out_valid_next = out_valid_reg;
        out_index_next = out_index_reg;
        out_pending_next = out_valid_reg ? write_left : 2'b00;
        restore_done_next = 1'b0;
        ram_read = 1'b0;

        // Keep a restore that arrives while reads still drain
        restore_pending_next = (restore_pending_reg || ckpt_restore) && lock_active && !ckpt_abort;

        case (state_reg)
            STATE_IDLE: begin
                if (ckpt_start) begin
                    // Latch the image size for the whole transfer
                    state_next = STATE_COMPARE;
                    last_index_next = cfg_img_words - IW_ONE;
                    issue_index_next[0] = {IW{1'b0}};
                    issue_index_next[1] = {IW{1'b0}};
                    issue_open_next = 2'b11;
                    pair_index_next = {IW{1'b0}};
                end else if ((ckpt_restore || (restore_pending_reg && lock_active)) && !ckpt_abort) begin
                    state_next = STATE_RESTORE;
                    restore_pending_next = 1'b0;
                    last_index_next = cfg_img_words - IW_ONE;
                    read_index_next = {IW{1'b0}};
                    read_open_next = 1'b1;
                    out_valid_next = 1'b0;
                end
            end

            STATE_COMPARE: begin
                if (cancel) begin
                    // Abandon the compare without a result and let outstanding reads drain
                    state_next = STATE_SETTLE;
                    issue_open_next = 2'b00;
                end else if (pair_valid_reg && !pair_equal) begin
                    // End early and let outstanding reads drain
                    state_next = STATE_SETTLE;
                    done_next = 1'b1;
                    match_next = 1'b0;
                    fail_word_next = pair_word_reg;
                    issue_open_next = 2'b00;
                end else if (pair_valid_reg && (pair_word_reg == last_index_reg)) begin
                    state_next = STATE_SETTLE;
                    done_next  = 1'b1;
                    match_next = 1'b1;
                end
            end

            STATE_SETTLE: begin
                if ((inflight_reg[0] == {LEVEL_W{1'b0}}) &&
                    (inflight_reg[1] == {LEVEL_W{1'b0}}) && (stuck_reg == 2'b00)) begin
                    state_next = STATE_IDLE;
                end else if (forget_reg && (stuck_reg == 2'b00) && (quiet_reg == QUIET_DONE) &&
                             (buf_out_valid == 2'b00)) begin
                    // Forget reads a hung core never answered, because after a fault no
                    // timeout is left to end this wait and the next compare needs the unit idle.
                    state_next = STATE_IDLE;
                    inflight_next[0] = {LEVEL_W{1'b0}};
                    inflight_next[1] = {LEVEL_W{1'b0}};
                end
            end

            default: begin
                // Read the next word once the current one is taken by both cores
                if (read_open_reg && !ckpt_abort && (!out_valid_reg || word_done)) begin
                    ram_read = 1'b1;
                    read_index_next = read_index_reg + 1'b1;
                    read_open_next = (read_index_reg != last_index_reg);
                    out_valid_next = 1'b1;
                    out_index_next = read_index_reg;
                    out_pending_next = 2'b11;
                end else if (word_done) begin
                    out_valid_next = 1'b0;
                end

                // Stop on a fault, keeping a presented word until both cores take it
                if (ckpt_abort) begin
                    read_open_next = 1'b0;
                end

                if (word_done && (out_index_reg == last_index_reg)) begin
                    state_next = STATE_IDLE;
                    restore_done_next = 1'b1;
                    out_valid_next = 1'b0;
                end else if (!read_open_reg && (!out_valid_reg || word_done)) begin
                    // End a stopped restore without its done pulse
                    state_next = STATE_IDLE;
                    out_valid_next = 1'b0;
                end
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= STATE_IDLE;
            last_index_reg <= {IW{1'b0}};
            issue_index_reg[0] <= {IW{1'b0}};
            issue_index_reg[1] <= {IW{1'b0}};
            issue_open_reg <= 2'b00;
            stuck_reg <= 2'b00;
            quiet_reg <= {QUIET_W{1'b0}};
            forget_reg <= 1'b0;
            inflight_reg[0] <= {LEVEL_W{1'b0}};
            inflight_reg[1] <= {LEVEL_W{1'b0}};
            pair_index_reg <= {IW{1'b0}};
            pair_valid_reg <= 1'b0;
            pair_word_reg <= {IW{1'b0}};
            done_reg <= 1'b0;
            match_reg <= 1'b0;
            fail_word_reg <= {IW{1'b0}};
            commit_wait_reg <= 1'b0;
            read_index_reg <= {IW{1'b0}};
            read_open_reg <= 1'b0;
            out_valid_reg <= 1'b0;
            out_index_reg <= {IW{1'b0}};
            out_pending_reg <= 2'b00;
            restore_done_reg <= 1'b0;
            restore_pending_reg <= 1'b0;
        end else begin
            state_reg <= state_next;
            last_index_reg <= last_index_next;
            issue_index_reg[0] <= issue_index_next[0];
            issue_index_reg[1] <= issue_index_next[1];
            issue_open_reg <= issue_open_next;
            stuck_reg <= read_valid & ~ck_st_ready;
            quiet_reg <= quiet_next;
            forget_reg <= (forget_reg || ckpt_abort) &&
                ((state_next == STATE_COMPARE) || (state_next == STATE_SETTLE));
            inflight_reg[0] <= inflight_next[0];
            inflight_reg[1] <= inflight_next[1];
            pair_index_reg <= pair_index_next;
            pair_valid_reg <= (state_reg == STATE_COMPARE) && (&buf_out_valid);
            pair_word_reg <= pair_index_reg;
            done_reg <= done_next;
            match_reg <= match_next;
            fail_word_reg <= fail_word_next;
            commit_wait_reg <= done_reg && match_reg && !cancel;
            read_index_reg <= read_index_next;
            read_open_reg <= read_open_next;
            out_valid_reg <= out_valid_next;
            out_index_reg <= out_index_next;
            out_pending_reg <= out_pending_next;
            restore_done_reg <= restore_done_next;
            restore_pending_reg <= restore_pending_next;
        end
    end

    // Register the paired words
    always @(posedge clk) begin
        if ((state_reg == STATE_COMPARE) && (&buf_out_valid)) begin
            pair_pri_reg <= buf_out_data[0*DW+:DW];
            pair_chk_reg <= buf_out_data[1*DW+:DW];
        end
    end

    // Share the single image port
    // The entry verify, the compare and the restore never overlap, so one port serves all.
    assign ram_en = img_we || compare_write || ram_read;
    assign ram_we = img_we || compare_write;
    assign ram_addr = img_we ? {1'b0, img_addr[WORD_W-1:0]} :
        compare_write ? {!active_reg, pair_word_reg[WORD_W-1:0]} :
        {active_reg, read_index_reg[WORD_W-1:0]};
    assign ram_wdata = img_we ? img_wdata : pair_pri_reg;

    cpo_ram_1rw #(
        .DEPTH(2 * IMG_WORDS),
        .WIDTH(DW)
    ) u_image (
        .clk(clk),
        .en(ram_en),
        .we(ram_we),
        .addr(ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    // Drive the state ports
    assign ck_st_valid = (state_reg == STATE_RESTORE) ? (out_valid_reg ? out_pending_reg : 2'b00) :
        read_valid;
    assign ck_st_write = (state_reg == STATE_RESTORE) ? 2'b11 : 2'b00;
    assign ck_st_addr[0*SW+:SW] = (state_reg == STATE_RESTORE) ? out_index_reg : issue_index_reg[0];
    assign ck_st_addr[1*SW+:SW] = (state_reg == STATE_RESTORE) ? out_index_reg : issue_index_reg[1];
    assign ck_st_wdata = {2{ram_rdata}};

    assign ckpt_done = done_reg;
    assign ckpt_match = match_reg;
    assign ckpt_fail_word = fail_word_reg;
    assign epoch_commit = commit_now;
    assign ckpt_restore_done = restore_done_reg;
    assign retry_exceeded = retry_exceeded_reg;
    assign restore_busy = (state_reg == STATE_RESTORE);

endmodule
