// Gate read address pipeline

`include "cpo_defs.vh"

module cpo_gate_read #(
    parameter LINES = `CPO_LINES
) (
    input wire clk,
    input wire rst_n,

    // Read address slice
    input wire ar_valid,
    output wire ar_ready,
    input wire [`CPO_AXI_A_W+`CPO_FID_W-`CPO_ID_W-1:0] ar_data,
    input wire [1:0] ar_state,
    input wire refuse,
    input wire ar_crosses,

    // Mode and lines
    input wire lock_active,
    input wire pipe_mode,
    input wire [LINES*`CPO_TAG_W-1:0] line_tag,
    input wire [LINES-1:0] line_valid,
    input wire [LINES-1:0] line_live,
    output wire held_issue,
    output wire [LINES-1:0] held_map,

    // Forwarding jobs
    input wire job_free,
    output wire job_alloc,
    output wire [`CPO_FID_W-1:0] job_id,
    output wire [LINES-1:0] job_map,
    output wire [5:0] job_offset,
    output wire [`CPO_LEN_W-1:0] job_len,
    output wire [`CPO_SIZE_W-1:0] job_size,
    output wire [`CPO_BURST_W-1:0] job_burst,

    // Refusal answers
    input wire answer_busy,
    output wire answer_load,
    output wire [`CPO_FID_W-1:0] answer_id,
    output wire [`CPO_LEN_W-1:0] answer_len,

    // Device-read side slot
    input wire slot_free,
    output wire slot_load,
    output wire [`CPO_AXI_A_W+`CPO_FID_W-`CPO_ID_W-1:0] slot_data,
    output wire [1:0] slot_state,
    input wire slot_ar_valid,
    input wire [`CPO_AXI_A_W+`CPO_FID_W-`CPO_ID_W-1:0] slot_ar_data,
    output wire slot_ar_ready,
    output wire slot_issue_locked,

    // Fabric read address
    output wire [`CPO_FID_W-1:0] m_axi_arid,
    output wire [`CPO_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_LEN_W-1:0] m_axi_arlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_arsize,
    output wire [`CPO_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_arcache,
    output wire [`CPO_PROT_W-1:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready
);

    localparam A_W = `CPO_AXI_A_W + `CPO_FID_W - `CPO_ID_W;
    localparam A_ID_LSB = A_W - `CPO_FID_W;
    localparam A_ADDR_LSB = A_ID_LSB - `CPO_ADDR_W;
    localparam A_LEN_LSB = A_ADDR_LSB - `CPO_LEN_W;
    localparam A_SIZE_LSB = A_LEN_LSB - `CPO_SIZE_W;
    localparam A_BURST_LSB = A_SIZE_LSB - `CPO_BURST_W;
    localparam A_LOCK = A_BURST_LSB - 1;
    localparam A_CACHE_LSB = A_LOCK - `CPO_CACHE_W;
    localparam [1:0] SEL_BYPASS = 2'd0;
    localparam [1:0] SEL_PIPE = 2'd1;
    localparam [1:0] SEL_SLOT = 2'd2;

    // Unpack the request
    wire ar_device;
    wire [`CPO_TAG_W-1:0] ar_tag;

    assign ar_device = !ar_data[A_CACHE_LSB+`CPO_CACHE_MODIFIABLE];
    assign ar_tag = ar_data[A_ADDR_LSB+6+:`CPO_TAG_W];

    // Classify against the line
    // The refusal and line-crossing tests were made before the read's slice, because the read's
    // acceptance loads that slice. The refusal follows the mode in which the read was taken.
    wire wait_pass;

    // After an exit an exclusive or multi-line read waits for the pass-through
    assign wait_pass = !lock_active && !refuse && (ar_crosses || ar_data[A_LOCK]);

    // Compare with every line whose B is still out
    reg [LINES-1:0] tag_hit;
    reg [LINES-1:0] match_now;
    integer line;

    always @(*) begin
        for (line = 0; line < LINES; line = line + 1) begin
            tag_hit[line]   = line_valid[line] && (line_tag[line*`CPO_TAG_W+:`CPO_TAG_W] == ar_tag);
            match_now[line] = tag_hit[line] && line_live[line];
        end
    end

    // Reduce and act
    reg r2_valid_reg;
    reg r2_refuse_reg;
    reg r2_device_reg;
    reg [A_W-1:0] r2_data_reg;
    reg [1:0] r2_state_reg;
    reg [LINES-1:0] r2_map_a_reg;
    reg [LINES-1:0] r2_map_b_reg;
    reg r2_map_b_sel_reg;
    reg r2_any_reg;
    reg hold_reg;
    reg [1:0] sel_reg;
    wire [LINES-1:0] r2_map_held;
    wire [LINES-1:0] r2_map;
    wire r2_match;
    wire r2_want;
    wire r2_done;
    wire r2_take;
    wire bypass_want;
    wire [1:0] sel;
    wire ar_issue;

    // Drop matched lines whose B is back
    // The fabric then holds their bytes. Only lines whose B is still out pass to a job, so the
    // gate drops every line with its B back at once, without waiting on this stage's issue.
    assign r2_map_held = r2_map_b_sel_reg ? r2_map_b_reg : r2_map_a_reg;
    assign r2_map = r2_map_held & line_live;
    assign r2_match = |r2_map;

    // Wait for a free job by a registered flag, which still counts the lines freed at the last
    // edge, and on a new read every valid line of its address, with its B back or not. The wait
    // then does not run from the line state into the stage's wide loads. It can only last one
    // cycle longer, and a job is still allocated by the exact match.
    assign r2_want = r2_valid_reg && !r2_refuse_reg && !r2_device_reg && (!r2_any_reg || job_free);
    assign answer_load = r2_valid_reg && r2_refuse_reg && !answer_busy;
    assign slot_load = r2_valid_reg && r2_device_reg && slot_free;
    assign r2_done = answer_load || slot_load || (ar_issue && (sel == SEL_PIPE));
    // Answer a refused read here even once the gate passes reads through
    assign r2_take = ar_valid && (pipe_mode || refuse) && !wait_pass && (!r2_valid_reg || r2_done);
    assign bypass_want = ar_valid &&
        ((!pipe_mode && !refuse && !r2_valid_reg) || (hold_reg && (sel_reg == SEL_BYPASS)));

    always @(posedge clk) begin
        if (!rst_n) begin
            r2_valid_reg  <= 1'b0;
            r2_refuse_reg <= 1'b0;
            r2_device_reg <= 1'b0;
            r2_map_b_sel_reg <= 1'b0;
            r2_any_reg    <= 1'b0;
        end else if (r2_take) begin
            r2_valid_reg  <= 1'b1;
            r2_refuse_reg <= refuse;
            r2_device_reg <= ar_device && !refuse;
            r2_map_b_sel_reg <= !r2_map_b_sel_reg;
            r2_any_reg    <= |tag_hit;
        end else begin
            if (r2_done) begin
                r2_valid_reg <= 1'b0;
            end
            r2_any_reg <= r2_match;
        end
    end

    // Keep the stage's line map in two registers that take turns
    // The one not in use loads the match of the read at the slice in every cycle and the one in
    // use drops freed lines, so neither waits on the late decision to take a read, which only
    // flips the select.
    always @(posedge clk) begin
        if (!rst_n) begin
            r2_map_a_reg <= {LINES{1'b0}};
            r2_map_b_reg <= {LINES{1'b0}};
        end else if (r2_map_b_sel_reg) begin
            r2_map_a_reg <= match_now;
            r2_map_b_reg <= r2_map;
        end else begin
            r2_map_a_reg <= r2_map;
            r2_map_b_reg <= match_now;
        end
    end

    always @(posedge clk) begin
        if (r2_take) begin
            r2_data_reg  <= ar_data;
            r2_state_reg <= ar_state;
        end
    end

    assign ar_ready = r2_take || (ar_issue && (sel == SEL_BYPASS));

    // Keep the matched lines from being freed in the cycle the AR goes out, when they pass to the
    // new job. The issue and the map leave apart, so the parent can look up the head line in the
    // map before the late issue decision joins it.
    assign held_issue = ar_issue && (sel == SEL_PIPE);
    assign held_map = r2_map_held;

    assign job_alloc = ar_issue && (sel == SEL_PIPE) && r2_match;
    assign job_id = r2_data_reg[A_ID_LSB+:`CPO_FID_W];
    assign job_map = r2_map;
    assign job_offset = r2_data_reg[A_ADDR_LSB+:6];
    assign job_len = r2_data_reg[A_LEN_LSB+:`CPO_LEN_W];
    assign job_size = r2_data_reg[A_SIZE_LSB+:`CPO_SIZE_W];
    assign job_burst = r2_data_reg[A_BURST_LSB+:`CPO_BURST_W];
    assign answer_id = r2_data_reg[A_ID_LSB+:`CPO_FID_W];
    assign answer_len = r2_data_reg[A_LEN_LSB+:`CPO_LEN_W];
    assign slot_data = r2_data_reg;
    assign slot_state = r2_state_reg;

    // Choose a source and keep it until the fabric takes it
    assign sel = hold_reg ? sel_reg : slot_ar_valid ? SEL_SLOT : r2_want ? SEL_PIPE : SEL_BYPASS;
    assign m_axi_arvalid = (sel == SEL_SLOT) ? slot_ar_valid :
        (sel == SEL_PIPE) ? r2_want : bypass_want;
    assign {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
            m_axi_arcache, m_axi_arprot} = (sel == SEL_SLOT) ? slot_ar_data :
        (sel == SEL_PIPE) ? r2_data_reg : ar_data;
    assign ar_issue = m_axi_arvalid && m_axi_arready;
    assign slot_ar_ready = m_axi_arready && (sel == SEL_SLOT);
    assign slot_issue_locked = hold_reg && (sel_reg == SEL_SLOT);

    always @(posedge clk) begin
        if (!rst_n) begin
            hold_reg <= 1'b0;
            sel_reg  <= SEL_BYPASS;
        end else begin
            hold_reg <= m_axi_arvalid && !m_axi_arready;
            sel_reg  <= sel;
        end
    end

endmodule
