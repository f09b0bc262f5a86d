// Gate read forwarding

`include "cpo_defs.vh"

module cpo_gate_fwd #(
    parameter LINES = `CPO_LINES
) (
    input wire clk,
    input wire rst_n,

    // Line FIFO
    input wire [$clog2(LINES)-1:0] head_index,
    input wire [LINES-1:0] line_valid,
    output wire [LINES-1:0] held_lines,

    // Forwarding jobs
    input wire job_alloc,
    input wire [`CPO_FID_W-1:0] job_id,
    input wire [LINES-1:0] job_map,
    input wire [5:0] job_offset,
    input wire [`CPO_LEN_W-1:0] job_len,
    input wire [`CPO_SIZE_W-1:0] job_size,
    input wire [`CPO_BURST_W-1:0] job_burst,
    output wire job_free,

    // Fabric read issue
    input wire ar_issue,
    input wire [`CPO_FID_W-1:0] ar_issue_id,

    // Responses made by the gate
    input wire answer_load,
    input wire [`CPO_FID_W-1:0] answer_id,
    input wire [`CPO_LEN_W-1:0] answer_len,
    input wire [`CPO_RESP_W-1:0] answer_resp,
    output wire answer_busy,

    // Array reads
    input wire drain_rd_en,
    input wire drain_rd_bank,
    output wire rd_en,
    output wire [$clog2(LINES)-1:0] rd_index,
    input wire [`CPO_LINE_BITS-1:0] rd_data,
    input wire [`CPO_LINE_BYTES-1:0] rd_valid,

    // Fabric read data
    input wire [`CPO_FID_W-1:0] m_axi_rid,
    input wire [`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [`CPO_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // Read data to the pair
    output wire [`CPO_FID_W-1:0] out_id,
    output wire [`CPO_DATA_W-1:0] out_data,
    output wire [`CPO_RESP_W-1:0] out_resp,
    output wire out_last,
    output wire out_valid,
    input wire out_ready
);

    localparam IDX_W = $clog2(LINES);
    localparam JOBS = `CPO_FWD_JOBS;
    localparam JOB_W = $clog2(JOBS);
    localparam IDS = 1 << `CPO_FID_W;
    localparam COUNT_W = 7;

    // Count fabric reads per ID
    reg [COUNT_W-1:0] id_count_reg[0:IDS-1];
    wire r_take;
    wire r_last_take;

    genvar fid;
    generate
        for (fid = 0; fid < IDS; fid = fid + 1) begin : g_id
            localparam [`CPO_FID_W-1:0] FID = fid;
            wire issue_here = ar_issue && (ar_issue_id == FID);
            wire return_here = r_last_take && (m_axi_rid == FID);

            always @(posedge clk) begin
                if (!rst_n) begin
                    id_count_reg[fid] <= {COUNT_W{1'b0}};
                end else if (issue_here && !return_here) begin
                    id_count_reg[fid] <= id_count_reg[fid] + 1'b1;
                end else if (return_here && !issue_here) begin
                    id_count_reg[fid] <= id_count_reg[fid] - 1'b1;
                end
            end
        end
    endgenerate

    // Count older reads of the same ID
    wire [COUNT_W-1:0] job_ahead_init;
    wire [COUNT_W-1:0] answer_ahead_base;
    wire [COUNT_W-1:0] answer_ahead_init;
    wire answer_issue_match;

    assign job_ahead_init = id_count_reg[job_id] -
        {{(COUNT_W - 1) {1'b0}}, r_last_take && (m_axi_rid == job_id)};

    // Add a read of the answer's ID that goes out in this cycle by a last select
    // The issue comes late from the read arbiter, so it does not enter the subtract.
    assign answer_ahead_base = id_count_reg[answer_id] -
        {{(COUNT_W - 1) {1'b0}}, r_last_take && (m_axi_rid == answer_id)};
    assign answer_issue_match = ar_issue && (ar_issue_id == answer_id);
    assign answer_ahead_init = answer_issue_match ? answer_ahead_base + 1'b1 : answer_ahead_base;

    // Job table
    reg [JOBS-1:0] job_valid_reg;
    reg [JOBS-1:0] job_ready_reg;
    reg [`CPO_FID_W-1:0] job_id_reg[0:JOBS-1];
    reg [COUNT_W-1:0] job_ahead_reg[0:JOBS-1];
    reg [5:0] job_offset_reg[0:JOBS-1];
    reg [`CPO_SIZE_W-1:0] job_size_reg[0:JOBS-1];
    reg [`CPO_BURST_W-1:0] job_burst_reg[0:JOBS-1];
    reg [5:0] job_wrap_reg[0:JOBS-1];
    reg [LINES-1:0] job_map_reg[0:JOBS-1];
    reg [`CPO_LINE_BITS-1:0] job_data_reg[0:JOBS-1];
    reg [`CPO_LINE_BYTES-1:0] job_bytes_reg[0:JOBS-1];
    reg [JOB_W-1:0] free_job;
    wire order_ready;
    // A wrap burst stays inside one line, so only the low bits of its size matter
    /* verilator lint_off UNUSEDSIGNAL */
    reg [15:0] job_bytes_total;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [5:0] job_wrap;
    integer scan;

    // Pick a free job
    always @(*) begin
        free_job = {JOB_W{1'b0}};
        for (scan = JOBS - 1; scan >= 0; scan = scan - 1) begin
            if (!job_valid_reg[scan]) begin
                free_job = scan[JOB_W-1:0];
            end
        end
        job_bytes_total = ({8'd0, job_len} + 16'd1) << job_size;
    end

    assign job_free = !(&job_valid_reg) && order_ready;
    assign job_wrap = job_bytes_total[5:0] - 6'd1;

    // Queue jobs for the line reader
    wire order_valid;
    wire [JOB_W-1:0] order_job;
    wire order_pop;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [$clog2(JOBS+1)-1:0] order_level;
    /* verilator lint_on UNUSEDSIGNAL */

    cpo_fifo #(
        .WIDTH(JOB_W),
        .DEPTH(JOBS)
    ) u_order (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(job_alloc),
        .in_ready(order_ready),
        .in_data(free_job),
        .out_valid(order_valid),
        .out_ready(order_pop),
        .out_data(order_job),
        .level(order_level)
    );

    // Keep the job at the head of the queue as a one-hot register
    // The queue's own head is a read and a decode of its pointer before it selects one of the job
    // maps, so a one-hot select straight from a register takes both off the pick path. An age
    // matrix gives the next head after an allocation or a pop.
    reg [JOBS-1:0] queued_reg;
    reg [JOBS-1:0] older_reg[0:JOBS-1];
    reg [JOBS-1:0] head_job_reg;
    reg [JOBS-1:0] queued_next;
    reg [JOBS-1:0] older_next[0:JOBS-1];
    reg [JOBS-1:0] head_job_next;
    reg [LINES-1:0] head_map;
    wire [JOBS-1:0] alloc_onehot;
    wire [JOBS-1:0] pop_onehot;
    integer row;
    integer column;

    assign alloc_onehot = job_alloc ? ({{(JOBS - 1) {1'b0}}, 1'b1} << free_job) : {JOBS{1'b0}};
    assign pop_onehot   = order_pop ? head_job_reg : {JOBS{1'b0}};

    always @(*) begin
        queued_next = (queued_reg & ~pop_onehot) | alloc_onehot;
        for (row = 0; row < JOBS; row = row + 1) begin
            for (column = 0; column < JOBS; column = column + 1) begin
                if (alloc_onehot[column]) begin
                    older_next[row][column] = row != column;
                end else if (alloc_onehot[row]) begin
                    older_next[row][column] = 1'b0;
                end else begin
                    older_next[row][column] = older_reg[row][column];
                end
            end
        end
        for (row = 0; row < JOBS; row = row + 1) begin
            head_job_next[row] = queued_next[row];
            for (column = 0; column < JOBS; column = column + 1) begin
                if (queued_next[column] && older_next[column][row]) begin
                    head_job_next[row] = 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            queued_reg   <= {JOBS{1'b0}};
            head_job_reg <= {JOBS{1'b0}};
            for (row = 0; row < JOBS; row = row + 1) begin
                older_reg[row] <= {JOBS{1'b0}};
            end
        end else begin
            queued_reg   <= queued_next;
            head_job_reg <= head_job_next;
            for (row = 0; row < JOBS; row = row + 1) begin
                older_reg[row] <= older_next[row];
            end
        end
    end

    always @(*) begin
        head_map = {LINES{1'b0}};
        for (row = 0; row < JOBS; row = row + 1) begin
            if (head_job_reg[row]) begin
                head_map = head_map | job_map_reg[row];
            end
        end
    end

    // Pick the oldest matched line, counting from the head
    reg pick_valid_reg;
    reg [IDX_W-1:0] pick_index_reg;
    reg [JOB_W-1:0] pick_job_reg;
    reg merge_valid_reg;
    reg [JOB_W-1:0] merge_job_reg;
    wire [LINES-1:0] order_map;
    wire [LINES-1:0] picked_line;
    reg [LINES-1:0] at_or_after_head_reg;
    wire upper_any;
    wire lower_any;
    wire [IDX_W-1:0] upper_index;
    wire [IDX_W-1:0] lower_index;

    // Mark the lines from the head on a cycle late
    // The head only moves by freeing its line, which no job map holds, so the lag changes no pick.
    // After a wrap the late mark holds only the old head line, and the search falls back to the
    // lowest line as it would with the new mark.
    always @(posedge clk) begin
        if (!rst_n) begin
            at_or_after_head_reg <= {LINES{1'b1}};
        end else begin
            at_or_after_head_reg <= {LINES{1'b1}} << head_index;
        end
    end

    genvar line;
    generate
        for (line = 0; line < LINES; line = line + 1) begin : g_age
            assign picked_line[line] = pick_valid_reg && (pick_index_reg == line);
        end
    endgenerate

    // Leave out the line already picked, whose bit clears only when it is read
    assign order_map = head_map & ~picked_line;

    cpo_pick_lowest #(
        .WIDTH(LINES)
    ) u_upper (
        .flags(order_map & at_or_after_head_reg),
        .any  (upper_any),
        .index(upper_index)
    );

    cpo_pick_lowest #(
        .WIDTH(LINES)
    ) u_lower (
        .flags(order_map),
        .any  (lower_any),
        .index(lower_index)
    );

    // Read each line from the bank the drain leaves free
    wire pick_free;
    wire pick_go;
    wire read_go;

    assign read_go = pick_valid_reg && !(drain_rd_en && (drain_rd_bank == pick_index_reg[0]));
    assign pick_free = !pick_valid_reg || read_go;
    assign pick_go = order_valid && pick_free && lower_any;
    assign order_pop = order_valid && pick_free && !lower_any;
    assign rd_en = read_go;
    assign rd_index = pick_index_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_valid_reg  <= 1'b0;
            merge_valid_reg <= 1'b0;
        end else begin
            if (pick_go) begin
                pick_valid_reg <= 1'b1;
            end else if (read_go) begin
                pick_valid_reg <= 1'b0;
            end
            merge_valid_reg <= read_go;
        end
    end

    always @(posedge clk) begin
        if (pick_go) begin
            pick_index_reg <= upper_any ? upper_index : lower_index;
            pick_job_reg   <= order_job;
        end
        if (read_go) begin
            merge_job_reg <= pick_job_reg;
        end
    end

    // Keep lines that a job still has to read
    reg [LINES-1:0] held_map;
    integer job;

    always @(*) begin
        held_map = {LINES{1'b0}};
        for (job = 0; job < JOBS; job = job + 1) begin
            held_map = held_map | job_map_reg[job];
        end
    end

    assign held_lines = held_map;

    // Split merge buffers into beats
    wire [`CPO_DATA_W-1:0] job_beat_data [0:JOBS*`CPO_BEATS_PER_LINE-1];
    wire [`CPO_STRB_W-1:0] job_beat_bytes[0:JOBS*`CPO_BEATS_PER_LINE-1];

    genvar slot;
    genvar chunk;
    generate
        for (slot = 0; slot < JOBS; slot = slot + 1) begin : g_job
            for (chunk = 0; chunk < `CPO_BEATS_PER_LINE; chunk = chunk + 1) begin : g_chunk
                assign job_beat_data[slot*`CPO_BEATS_PER_LINE+chunk] =
                    job_data_reg[slot][chunk*`CPO_DATA_W+:`CPO_DATA_W];
                assign job_beat_bytes[slot*`CPO_BEATS_PER_LINE+chunk] =
                    job_bytes_reg[slot][chunk*`CPO_STRB_W+:`CPO_STRB_W];
            end
        end
    endgenerate

    // Find the job that owns the fabric beat
    reg [JOBS-1:0] own;
    reg [`CPO_DATA_W-1:0] own_data;
    reg [`CPO_STRB_W-1:0] own_bytes;
    wire own_any;
    wire own_ready;
    wire [JOBS-1:0] merging_job;

    always @(*) begin
        own_data  = {`CPO_DATA_W{1'b0}};
        own_bytes = {`CPO_STRB_W{1'b0}};
        for (job = 0; job < JOBS; job = job + 1) begin
            own[job] = job_valid_reg[job] && (job_id_reg[job] == m_axi_rid) &&
                (job_ahead_reg[job] == {COUNT_W{1'b0}});
            if (own[job]) begin
                own_data  = own_data | job_beat_data[{job[JOB_W-1:0], job_offset_reg[job][5:4]}];
                own_bytes = own_bytes | job_beat_bytes[{job[JOB_W-1:0], job_offset_reg[job][5:4]}];
            end
        end
    end

    assign own_any = |own;
    // A job marked ready may still have its last line in the merge stage
    assign merging_job = merge_valid_reg ? ({{(JOBS - 1) {1'b0}}, 1'b1} << merge_job_reg) :
        {JOBS{1'b0}};
    assign own_ready = |(own & job_ready_reg & ~merging_job);

    // Answer refused and overtaken reads
    reg answer_valid_reg;
    reg [`CPO_FID_W-1:0] answer_id_reg;
    reg [`CPO_LEN_W-1:0] answer_beats_reg;
    reg [`CPO_RESP_W-1:0] answer_resp_reg;
    reg [COUNT_W-1:0] answer_ahead_reg;
    wire answer_send;
    wire answer_take;
    wire answer_last;

    assign answer_send = answer_valid_reg && (answer_ahead_reg == {COUNT_W{1'b0}});
    assign answer_take = answer_send && out_ready;
    assign answer_last = answer_beats_reg == {`CPO_LEN_W{1'b0}};
    assign answer_busy = answer_valid_reg;

    // Merge gated bytes over the fabric beat
    reg [`CPO_DATA_W-1:0] merged_data;
    integer lane;

    always @(*) begin
        for (lane = 0; lane < `CPO_STRB_W; lane = lane + 1) begin
            merged_data[lane*8+:8] = own_bytes[lane] ? own_data[lane*8+:8] : m_axi_rdata[lane*8+:8];
        end
    end

    assign m_axi_rready = out_ready && !answer_send && !(own_any && !own_ready);
    assign r_take = m_axi_rvalid && m_axi_rready;
    assign r_last_take = r_take && m_axi_rlast;

    assign out_valid = answer_send || (m_axi_rvalid && !(own_any && !own_ready));
    assign out_id = answer_send ? answer_id_reg : m_axi_rid;
    assign out_data = answer_send ? {`CPO_DATA_W{1'b0}} : merged_data;
    assign out_resp = answer_send ? answer_resp_reg : m_axi_rresp;
    assign out_last = answer_send ? answer_last : m_axi_rlast;

    always @(posedge clk) begin
        if (!rst_n) begin
            answer_valid_reg <= 1'b0;
            answer_id_reg <= {`CPO_FID_W{1'b0}};
            answer_beats_reg <= {`CPO_LEN_W{1'b0}};
            answer_resp_reg <= `CPO_RESP_OKAY;
            answer_ahead_reg <= {COUNT_W{1'b0}};
        end else if (answer_load) begin
            answer_valid_reg <= 1'b1;
            answer_id_reg <= answer_id;
            answer_beats_reg <= answer_len;
            answer_resp_reg <= answer_resp;
            answer_ahead_reg <= answer_ahead_init;
        end else begin
            if (r_last_take && (m_axi_rid == answer_id_reg) &&
                (answer_ahead_reg != {COUNT_W{1'b0}})) begin
                answer_ahead_reg <= answer_ahead_reg - 1'b1;
            end
            if (answer_take) begin
                answer_beats_reg <= answer_beats_reg - 1'b1;
                if (answer_last) begin
                    answer_valid_reg <= 1'b0;
                end
            end
        end
    end

    // Update the job table
    reg [5:0] size_mask  [0:JOBS-1];
    reg [5:0] offset_next[0:JOBS-1];

    always @(*) begin
        for (job = 0; job < JOBS; job = job + 1) begin
            size_mask[job] = (6'd1 << job_size_reg[job]) - 6'd1;
            case (job_burst_reg[job])
                `CPO_BURST_FIXED: offset_next[job] = job_offset_reg[job];
                `CPO_BURST_WRAP:
                offset_next[job] = (job_offset_reg[job] & ~job_wrap_reg[job]) |
                    (((job_offset_reg[job] & ~size_mask[job]) + size_mask[job] + 6'd1) &
                     job_wrap_reg[job]);
                default:
                offset_next[job] = (job_offset_reg[job] & ~size_mask[job]) + size_mask[job] + 6'd1;
            endcase
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            job_valid_reg <= {JOBS{1'b0}};
            job_ready_reg <= {JOBS{1'b0}};
            for (job = 0; job < JOBS; job = job + 1) begin
                job_id_reg[job] <= {`CPO_FID_W{1'b0}};
                job_ahead_reg[job] <= {COUNT_W{1'b0}};
                job_offset_reg[job] <= 6'd0;
                job_size_reg[job] <= {`CPO_SIZE_W{1'b0}};
                job_burst_reg[job] <= {`CPO_BURST_W{1'b0}};
                job_wrap_reg[job] <= 6'd0;
                job_map_reg[job] <= {LINES{1'b0}};
                job_bytes_reg[job] <= {`CPO_LINE_BYTES{1'b0}};
            end
        end else begin
            for (job = 0; job < JOBS; job = job + 1) begin
                job_map_reg[job] <= job_map_reg[job] & line_valid;
                if (read_go && (pick_job_reg == job[JOB_W-1:0])) begin
                    job_map_reg[job][pick_index_reg] <= 1'b0;
                end
                if (order_pop && (order_job == job[JOB_W-1:0])) begin
                    job_ready_reg[job] <= 1'b1;
                end
                if (r_last_take && (m_axi_rid == job_id_reg[job]) &&
                    (job_ahead_reg[job] != {COUNT_W{1'b0}})) begin
                    job_ahead_reg[job] <= job_ahead_reg[job] - 1'b1;
                end
                if (r_take && own[job]) begin
                    job_offset_reg[job] <= offset_next[job];
                    if (m_axi_rlast) begin
                        job_valid_reg[job] <= 1'b0;
                    end
                end
                if (merge_valid_reg && (merge_job_reg == job[JOB_W-1:0])) begin
                    job_bytes_reg[job] <= job_bytes_reg[job] | rd_valid;
                end
                if (job_alloc && (free_job == job[JOB_W-1:0])) begin
                    job_valid_reg[job] <= 1'b1;
                    job_ready_reg[job] <= 1'b0;
                    job_id_reg[job] <= job_id;
                    job_ahead_reg[job] <= job_ahead_init;
                    job_offset_reg[job] <= job_offset;
                    job_size_reg[job] <= job_size;
                    job_burst_reg[job] <= job_burst;
                    job_wrap_reg[job] <= job_wrap;
                    job_map_reg[job] <= job_map & line_valid;
                    job_bytes_reg[job] <= {`CPO_LINE_BYTES{1'b0}};
                end
            end
        end
    end

    // Overlay younger lines on older ones
    always @(posedge clk) begin
        for (job = 0; job < JOBS; job = job + 1) begin
            if (merge_valid_reg && (merge_job_reg == job[JOB_W-1:0])) begin
                for (lane = 0; lane < `CPO_LINE_BYTES; lane = lane + 1) begin
                    if (rd_valid[lane]) begin
                        job_data_reg[job][lane*8+:8] <= rd_data[lane*8+:8];
                    end
                end
            end
        end
    end

endmodule
