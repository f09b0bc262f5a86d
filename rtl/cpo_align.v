// Entry, exit and clear state transfers

`include "cpo_defs.vh"

module cpo_align (
    input wire clk,
    input wire rst_n,

    // Operation control
    input wire align_start,
    input wire [1:0] align_op,
    output wire align_done,
    output wire align_fail,
    output wire [`CPO_IMG_W-1:0] align_fail_word,

    // Settings
    input wire [`CPO_IMG_W-1:0] cfg_img_words,
    input wire [`CPO_RETRY_W-1:0] cfg_retry_limit,
    input wire [`CPO_BOOT_W-1:0] cfg_boot,
    input wire [`CPO_BOOT_W-1:0] cfg_pboot,
    input wire boot_take,

    // Checkpoint unit state requests
    input wire [1:0] ck_st_valid,
    output wire [1:0] ck_st_ready,
    input wire [1:0] ck_st_write,
    input wire [2*`CPO_ST_ADDR_W-1:0] ck_st_addr,
    input wire [2*`CPO_ST_DATA_W-1:0] ck_st_wdata,
    output wire [1:0] ck_st_rvalid,
    output wire [2*`CPO_ST_DATA_W-1:0] ck_st_rdata,

    // Core state ports
    output wire [1:0] core_st_valid,
    input wire [1:0] core_st_ready,
    output wire [1:0] core_st_write,
    output wire [2*`CPO_ST_ADDR_W-1:0] core_st_addr,
    output wire [2*`CPO_ST_DATA_W-1:0] core_st_wdata,
    input wire [1:0] core_st_rvalid,
    input wire [2*`CPO_ST_DATA_W-1:0] core_st_rdata,

    // Image 0 writes
    output wire img_we,
    output wire [`CPO_IMG_W-1:0] img_addr,
    output wire [`CPO_ST_DATA_W-1:0] img_wdata
);

    localparam [1:0] OP_ENTRY = 2'd0;
    localparam [1:0] OP_CLEAR = 2'd2;
    localparam [2:0] STATE_IDLE = 3'd0;
    localparam [2:0] STATE_COPY = 3'd1;
    localparam [2:0] STATE_CTRL = 3'd2;
    localparam [2:0] STATE_VERIFY = 3'd3;
    localparam [2:0] STATE_BOOT = 3'd4;
    localparam [2:0] STATE_FINISH = 3'd5;
    localparam BUFFER_DEPTH = 8;
    localparam LEVEL_W = $clog2(BUFFER_DEPTH + 1);
    localparam [LEVEL_W:0] CREDIT_LIMIT = BUFFER_DEPTH;
    localparam AW = `CPO_ST_ADDR_W;
    localparam DW = `CPO_ST_DATA_W;
    localparam IW = `CPO_IMG_W;

    // Operation state
    reg [2:0] state_reg;
    reg [2:0] state_next;
    reg [1:0] op_reg;
    reg [1:0] op_next;
    reg [IW-1:0] last_index_reg;
    reg [IW-1:0] last_index_next;
    reg [`CPO_RETRY_W-1:0] retry_left_reg;
    reg [`CPO_RETRY_W-1:0] retry_left_next;
    reg [`CPO_BOOT_W-1:0] boot_reg;
    reg [`CPO_BOOT_W-1:0] boot_next;
    reg [`CPO_BOOT_W-1:0] pboot_reg;
    reg [`CPO_BOOT_W-1:0] pboot_next;
    reg [`CPO_BOOT_W-1:0] op_boot_reg;
    reg [`CPO_BOOT_W-1:0] op_boot_next;
    reg [`CPO_BOOT_W-1:0] op_pboot_reg;
    reg [`CPO_BOOT_W-1:0] op_pboot_next;

    // Word counters
    reg [IW-1:0] read_index_reg;
    reg [IW-1:0] read_index_next;
    reg read_open_reg;
    reg read_open_next;
    reg [IW-1:0] write_index_reg;
    reg [IW-1:0] write_index_next;
    reg [IW-1:0] check_index_reg;
    reg [IW-1:0] check_index_next;
    reg check_open_reg;
    reg check_open_next;

    // Request registers toward the cores
    reg [1:0] req_valid_reg;
    reg [1:0] req_valid_next;
    reg [1:0] req_write_reg;
    reg [1:0] req_write_next;
    reg [2*AW-1:0] req_addr_reg;
    reg [2*AW-1:0] req_addr_next;
    reg [2*DW-1:0] req_wdata_reg;
    reg [2*DW-1:0] req_wdata_next;

    // Compare stage and result
    reg compare_valid_reg;
    reg compare_valid_next;
    reg [IW-1:0] compare_index_reg;
    reg [IW-1:0] compare_index_next;
    reg [DW-1:0] compare_pri_reg;
    reg [DW-1:0] compare_pri_next;
    reg [DW-1:0] compare_chk_reg;
    reg [DW-1:0] compare_chk_next;
    reg mismatch_seen_reg;
    reg mismatch_seen_next;
    reg [IW-1:0] fail_word_reg;
    reg [IW-1:0] fail_word_next;
    reg done_reg;
    reg done_next;
    reg fail_reg;
    reg fail_next;

    // Response buffers and credits
    reg [1:0] buffer_pop;
    reg [1:0] load_read;
    wire [1:0] port_free;
    wire [1:0] buffer_push;
    wire [1:0] buffer_valid;
    wire [2*DW-1:0] buffer_data;
    wire [1:0] credit_ok;
    wire busy;

    // Credits keep each buffer from filling, so the input ready is left to the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [1:0] buffer_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign busy = (state_reg != STATE_IDLE);
    assign port_free = ~req_valid_reg | core_st_ready;
    assign buffer_push = core_st_rvalid & {2{busy}};

    genvar core;
    generate
        for (core = 0; core < 2; core = core + 1) begin : g_core
            reg  [LEVEL_W-1:0] outstanding_reg;
            wire [LEVEL_W-1:0] level;
            wire [  LEVEL_W:0] credit_used;

            // Buffer read responses
            cpo_fifo #(
                .WIDTH(DW),
                .DEPTH(BUFFER_DEPTH)
            ) u_buffer (
                .clk(clk),
                .rst_n(rst_n),
                .in_valid(buffer_push[core]),
                .in_ready(buffer_ready[core]),
                .in_data(core_st_rdata[core*DW+:DW]),
                .out_valid(buffer_valid[core]),
                .out_ready(buffer_pop[core]),
                .out_data(buffer_data[core*DW+:DW]),
                .level(level)
            );

            // Count reads without a response
            always @(posedge clk) begin
                if (!rst_n) begin
                    outstanding_reg <= {LEVEL_W{1'b0}};
                end else if (load_read[core] && !buffer_push[core]) begin
                    outstanding_reg <= outstanding_reg + 1'b1;
                end else if (!load_read[core] && buffer_push[core]) begin
                    outstanding_reg <= outstanding_reg - 1'b1;
                end
            end

            assign credit_used = {1'b0, outstanding_reg} + {1'b0, level};
            assign credit_ok[core] = (credit_used < CREDIT_LIMIT);
        end
    endgenerate

    // Sequence the transfers
    always @* begin
        state_next = state_reg;
        op_next = op_reg;
        last_index_next = last_index_reg;
        retry_left_next = retry_left_reg;
        boot_next = boot_reg;
        pboot_next = pboot_reg;
        op_boot_next = op_boot_reg;
        op_pboot_next = op_pboot_reg;
        read_index_next = read_index_reg;
        read_open_next = read_open_reg;
        write_index_next = write_index_reg;
        check_index_next = check_index_reg;
        check_open_next = check_open_reg;
        req_valid_next = req_valid_reg & ~port_free;
        req_write_next = req_write_reg;
        req_addr_next = req_addr_reg;
        req_wdata_next = req_wdata_reg;
        compare_valid_next = 1'b0;
        compare_index_next = compare_index_reg;
        compare_pri_next = compare_pri_reg;
        compare_chk_next = compare_chk_reg;
        mismatch_seen_next = mismatch_seen_reg;
        fail_word_next = fail_word_reg;
        done_next = 1'b0;
        fail_next = 1'b0;
        buffer_pop = 2'b00;
        load_read = 2'b00;

        // Keep the boot addresses from the start of the exit or clear
        if (boot_take) begin
            boot_next  = cfg_boot;
            pboot_next = cfg_pboot;
        end

        // Note the first differing word of this pass
        if (compare_valid_reg && (compare_pri_reg != compare_chk_reg) && !mismatch_seen_reg) begin
            mismatch_seen_next = 1'b1;
            fail_word_next = compare_index_reg;
        end

        case (state_reg)
            STATE_IDLE: begin
                if (align_start) begin
                    // Latch the settings for the whole operation
                    op_next = align_op;
                    last_index_next = cfg_img_words - 1'b1;
                    retry_left_next = cfg_retry_limit;
                    read_index_next = {IW{1'b0}};
                    read_open_next = 1'b1;
                    write_index_next = {IW{1'b0}};
                    mismatch_seen_next = 1'b0;
                    state_next = (align_op == OP_ENTRY) ? STATE_COPY : STATE_BOOT;

                    // Work from the addresses taken so far, so a clear that starts while an
                    // earlier operation still runs changes nothing under that operation
                    op_boot_next = boot_next;
                    op_pboot_next = pboot_next;
                end
            end

            STATE_COPY: begin
                // Read the primary
                if (read_open_reg && port_free[0] && credit_ok[0]) begin
                    load_read[0] = 1'b1;
                    req_valid_next[0] = 1'b1;
                    req_write_next[0] = 1'b0;
                    req_addr_next[0*AW+:AW] = read_index_reg;
                    read_index_next = read_index_reg + 1'b1;
                    read_open_next = (read_index_reg != last_index_reg);
                end

                // Write each response into the checker
                if (buffer_valid[0] && port_free[1]) begin
                    buffer_pop[0] = 1'b1;
                    req_valid_next[1] = 1'b1;
                    req_write_next[1] = 1'b1;
                    req_addr_next[1*AW+:AW] = write_index_reg;
                    req_wdata_next[1*DW+:DW] = buffer_data[0*DW+:DW];
                    write_index_next = write_index_reg + 1'b1;
                    if (write_index_reg == last_index_reg) begin
                        state_next = STATE_CTRL;
                    end
                end
            end

            STATE_CTRL: begin
                if (&port_free) begin
                    // Set write-through for lock, clear it otherwise
                    req_valid_next = 2'b11;
                    req_write_next = 2'b11;
                    req_addr_next = {2{`CPO_ST_CTRL_WORD}};
                    req_wdata_next = {2{{(DW - 1) {1'b0}}, (op_reg == OP_ENTRY)}};
                    read_index_next = {IW{1'b0}};
                    read_open_next = 1'b1;
                    check_index_next = {IW{1'b0}};
                    check_open_next = 1'b1;
                    state_next = (op_reg == OP_ENTRY) ? STATE_VERIFY : STATE_FINISH;
                end
            end

            STATE_VERIFY: begin
                // Read both cores in parallel
                if (read_open_reg && (&port_free) && (&credit_ok)) begin
                    load_read = 2'b11;
                    req_valid_next = 2'b11;
                    req_write_next = 2'b00;
                    req_addr_next = {2{read_index_reg}};
                    read_index_next = read_index_reg + 1'b1;
                    read_open_next = (read_index_reg != last_index_reg);
                end

                // Pair the responses for the compare stage
                if (check_open_reg && (&buffer_valid)) begin
                    buffer_pop = 2'b11;
                    compare_valid_next = 1'b1;
                    compare_index_next = check_index_reg;
                    compare_pri_next = buffer_data[0*DW+:DW];
                    compare_chk_next = buffer_data[1*DW+:DW];
                    check_index_next = check_index_reg + 1'b1;
                    check_open_next = (check_index_reg != last_index_reg);
                end

                // Finish, recopy or give up once the last word is compared
                if (!check_open_reg && !compare_valid_reg) begin
                    if (!mismatch_seen_reg) begin
                        done_next  = 1'b1;
                        state_next = STATE_IDLE;
                    end else if (retry_left_reg != {`CPO_RETRY_W{1'b0}}) begin
                        retry_left_next = retry_left_reg - 1'b1;
                        read_index_next = {IW{1'b0}};
                        read_open_next = 1'b1;
                        write_index_next = {IW{1'b0}};
                        mismatch_seen_next = 1'b0;
                        state_next = STATE_COPY;
                    end else begin
                        done_next  = 1'b1;
                        fail_next  = 1'b1;
                        state_next = STATE_IDLE;
                    end
                end
            end

            STATE_BOOT: begin
                if (&port_free) begin
                    // Point the checker, and on a clear the primary, at its boot address
                    req_valid_next = {1'b1, (op_reg == OP_CLEAR)};
                    req_write_next = 2'b11;
                    req_addr_next = {2{`CPO_ST_PC_WORD}};
                    req_wdata_next = {op_boot_reg, op_pboot_reg};
                    state_next = STATE_CTRL;
                end
            end

            STATE_FINISH: begin
                if (&port_free) begin
                    done_next  = 1'b1;
                    state_next = STATE_IDLE;
                end
            end

            default: begin
                state_next = STATE_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= STATE_IDLE;
            op_reg <= OP_ENTRY;
            last_index_reg <= {IW{1'b0}};
            retry_left_reg <= {`CPO_RETRY_W{1'b0}};
            read_index_reg <= {IW{1'b0}};
            read_open_reg <= 1'b0;
            write_index_reg <= {IW{1'b0}};
            check_index_reg <= {IW{1'b0}};
            check_open_reg <= 1'b0;
            req_valid_reg <= 2'b00;
            req_write_reg <= 2'b00;
            req_addr_reg <= {2 * AW{1'b0}};
            compare_valid_reg <= 1'b0;
            compare_index_reg <= {IW{1'b0}};
            mismatch_seen_reg <= 1'b0;
            fail_word_reg <= {IW{1'b0}};
            done_reg <= 1'b0;
            fail_reg <= 1'b0;
        end else begin
            state_reg <= state_next;
            op_reg <= op_next;
            last_index_reg <= last_index_next;
            retry_left_reg <= retry_left_next;
            read_index_reg <= read_index_next;
            read_open_reg <= read_open_next;
            write_index_reg <= write_index_next;
            check_index_reg <= check_index_next;
            check_open_reg <= check_open_next;
            req_valid_reg <= req_valid_next;
            req_write_reg <= req_write_next;
            req_addr_reg <= req_addr_next;
            compare_valid_reg <= compare_valid_next;
            compare_index_reg <= compare_index_next;
            mismatch_seen_reg <= mismatch_seen_next;
            fail_word_reg <= fail_word_next;
            done_reg <= done_next;
            fail_reg <= fail_next;
        end
    end

    // Hold data words without reset
    always @(posedge clk) begin
        boot_reg <= boot_next;
        pboot_reg <= pboot_next;
        op_boot_reg <= op_boot_next;
        op_pboot_reg <= op_pboot_next;
        req_wdata_reg <= req_wdata_next;
        compare_pri_reg <= compare_pri_next;
        compare_chk_reg <= compare_chk_next;
    end

    // Pass the checkpoint unit through while idle
    assign core_st_valid = busy ? req_valid_reg : ck_st_valid;
    assign core_st_write = busy ? req_write_reg : ck_st_write;
    assign core_st_addr = busy ? req_addr_reg : ck_st_addr;
    assign core_st_wdata = busy ? req_wdata_reg : ck_st_wdata;
    assign ck_st_ready = busy ? 2'b00 : core_st_ready;
    assign ck_st_rvalid = busy ? 2'b00 : core_st_rvalid;
    assign ck_st_rdata = core_st_rdata;

    assign align_done = done_reg;
    assign align_fail = fail_reg;
    assign align_fail_word = fail_word_reg;
    assign img_we = compare_valid_reg;
    assign img_addr = compare_index_reg;
    assign img_wdata = compare_pri_reg;

endmodule
