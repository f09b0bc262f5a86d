// Gated write buffer

`include "cpo_defs.vh"

module cpo_gate #(
    parameter LINES = `CPO_LINES
) (
    input wire clk,
    input wire rst_n,

    // Pair side
    input wire [`CPO_FID_W-1:0] s_axi_awid,
    input wire [`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [`CPO_BURST_W-1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [`CPO_PROT_W-1:0] s_axi_awprot,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [`CPO_FID_W-1:0] s_axi_bid,
    output wire [`CPO_RESP_W-1:0] s_axi_bresp,
    output wire s_axi_bvalid,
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
    output wire s_axi_arready,
    output wire [`CPO_FID_W-1:0] s_axi_rid,
    output wire [`CPO_DATA_W-1:0] s_axi_rdata,
    output wire [`CPO_RESP_W-1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,

    // Fabric side
    output wire [`CPO_FID_W-1:0] m_axi_awid,
    output wire [`CPO_ADDR_W-1:0] m_axi_awaddr,
    output wire [`CPO_LEN_W-1:0] m_axi_awlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_awsize,
    output wire [`CPO_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_awcache,
    output wire [`CPO_PROT_W-1:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`CPO_DATA_W-1:0] m_axi_wdata,
    output wire [`CPO_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`CPO_FID_W-1:0] m_axi_bid,
    input wire [`CPO_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`CPO_FID_W-1:0] m_axi_arid,
    output wire [`CPO_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_LEN_W-1:0] m_axi_arlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_arsize,
    output wire [`CPO_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_arcache,
    output wire [`CPO_PROT_W-1:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`CPO_FID_W-1:0] m_axi_rid,
    input wire [`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [`CPO_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // Control and status
    input wire lock_active,
    input wire gate_discard,
    input wire epoch_commit,
    input wire cfg_load,
    input wire [`CPO_WMARK_W-1:0] cfg_wmark,
    input wire [`CPO_SKEW_W-1:0] cfg_skew,
    input wire log_room,
    output wire gate_ckpt_req,
    output wire gate_open_busy,
    output wire gate_empty,
    output wire gate_write_error,
    output wire gate_prot_error
);

    localparam IDX_W = $clog2(LINES);
    localparam PTR_W = IDX_W + 1;
    localparam ROW_W = IDX_W - 1;
    localparam BANK_LINES = LINES / 2;
    localparam A_W = `CPO_AXI_A_W + `CPO_FID_W - `CPO_ID_W;
    localparam AW_W = A_W + 5;
    localparam KEY_W = `CPO_TAG_W + `CPO_PROT_W + `CPO_CACHE_W;
    localparam WD_W = `CPO_DATA_W + `CPO_STRB_W + 1;
    localparam RD_W = `CPO_FID_W + `CPO_DATA_W + `CPO_RESP_W + 1;
    localparam ATTR_W = `CPO_TAG_W + `CPO_PROT_W + `CPO_CACHE_W + 7 + `CPO_SIZE_W + `CPO_BURST_W +
        `CPO_FID_W;
    localparam COUNT_W = 8;
    localparam [COUNT_W-1:0] ROUTE_MAX = 8'd255;
    localparam [31:0] LINES_WIDE = LINES;
    localparam [PTR_W-1:0] LINE_COUNT = LINES_WIDE[PTR_W-1:0];
    localparam [31:0] LAST_LINE_COUNT_WIDE = LINES - 1;
    localparam [PTR_W-1:0] LAST_LINE_COUNT = LAST_LINE_COUNT_WIDE[PTR_W-1:0];
    localparam [31:0] OPEN_LIMIT_WIDE = LINES * `CPO_GATE_OPEN_LIMIT / `CPO_LINES;
    localparam [PTR_W-1:0] OPEN_LIMIT = OPEN_LIMIT_WIDE[PTR_W-1:0];
    localparam WMARK_SHIFT = 17;
    localparam PRODUCT_W = WMARK_SHIFT + PTR_W;
    localparam [31:0] WMARK_FACTOR_WIDE = OPEN_LIMIT_WIDE * 1311;
    localparam [PRODUCT_W-1:0] WMARK_FACTOR = WMARK_FACTOR_WIDE[PRODUCT_W-1:0];
    localparam [3:0] PROT_PENDING_MAX = 4'd7;
    localparam [`CPO_SKEW_W:0] FLAG_LATENCY = 3;
    localparam [`CPO_SKEW_W:0] AGE_ZERO = 0;

    // Open the ports in the first cycle after reset
    reg port_open_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            port_open_reg <= 1'b0;
        end else begin
            port_open_reg <= 1'b1;
        end
    end

    // Register the inputs
    reg pass_reg;
    wire aw_open;
    wire aw_in_ready;
    wire aw_valid;
    wire aw_ready;
    wire [AW_W-1:0] aw_data;
    reg discard_parity_reg;
    wire w_valid;
    wire w_ready;
    wire [WD_W-1:0] w_data;
    wire ar_valid;
    wire ar_ready;
    wire [A_W-1:0] ar_data;
    wire [1:0] ar_state;
    wire ar_refused;
    wire ar_crosses;

    // Classify each write before its slice
    // The intake's acceptance loads this slice, so the refusal, device and line tests ride in the
    // payload instead of being decoded from the slice's own address bits in the same cycle.
    wire aw_in_crosses;
    wire aw_in_device;
    wire aw_in_refuse;
    wire aw_in_same_line;
    wire [KEY_W-1:0] aw_in_key;
    reg [KEY_W-1:0] aw_last_key_reg;

    cpo_gate_span u_aw_span (
        .offset(s_axi_awaddr[5:0]),
        .len(s_axi_awlen),
        .size(s_axi_awsize),
        .burst(s_axi_awburst),
        .crosses(aw_in_crosses)
    );

    assign aw_in_device = !s_axi_awcache[`CPO_CACHE_MODIFIABLE];
    assign aw_in_refuse = aw_in_crosses || s_axi_awlock ||
        (aw_in_device && (s_axi_awlen != {`CPO_LEN_W{1'b0}}));
    assign aw_in_key = {s_axi_awaddr[`CPO_ADDR_W-1:6], s_axi_awprot, s_axi_awcache};
    assign aw_in_same_line = aw_in_key == aw_last_key_reg;

    // Remember the line and attributes of the last write that is not refused
    // While the intake's youngest line is valid, the last such write allocated it or merged into
    // it, so this compare gives the intake's line test for a burst's first beat.
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_last_key_reg <= {KEY_W{1'b0}};
        end else if (s_axi_awvalid && s_axi_awready && !aw_in_refuse) begin
            aw_last_key_reg <= aw_in_key;
        end
    end

    // Tag each write and read with the discard state it was taken in
    cpo_axi_slice #(
        .WIDTH(AW_W)
    ) u_aw_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(s_axi_awvalid && aw_open),
        .s_ready(aw_in_ready),
        .s_data({
            gate_discard,
            discard_parity_reg,
            aw_in_refuse,
            aw_in_device,
            aw_in_same_line,
            s_axi_awid,
            s_axi_awaddr,
            s_axi_awlen,
            s_axi_awsize,
            s_axi_awburst,
            s_axi_awlock,
            s_axi_awcache,
            s_axi_awprot
        }),
        .m_valid(aw_valid),
        .m_ready(aw_ready),
        .m_data(aw_data)
    );

    assign s_axi_awready = aw_in_ready && aw_open;

    cpo_axi_slice #(
        .WIDTH(WD_W)
    ) u_w_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(s_axi_wvalid),
        .s_ready(s_axi_wready),
        .s_data({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
        .m_valid(w_valid),
        .m_ready(w_ready),
        .m_data(w_data)
    );

    // Keep an exclusive or multi-line read out while the gate drains after an exit
    // The check looks at a request that waits and opens ARREADY a cycle later, which is sound
    // because AXI holds a waiting request's payload. ARREADY never follows the payload of its own
    // cycle, so after an exit a read is taken at most every other cycle. Discard state is not such
    // a drain, because it refuses these reads and the pass-through comes only with its release.
    reg  ar_clear_reg;
    wire ar_in_crosses;
    wire ar_in_refused;
    wire ar_in_ready;
    wire ar_open;
    wire post_exit;

    cpo_gate_span u_ar_span (
        .offset(s_axi_araddr[5:0]),
        .len(s_axi_arlen),
        .size(s_axi_arsize),
        .burst(s_axi_arburst),
        .crosses(ar_in_crosses)
    );

    assign post_exit = !pass_reg && !lock_active && !gate_discard;
    assign ar_open   = !post_exit || ar_clear_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_clear_reg <= 1'b0;
        end else begin
            ar_clear_reg <= s_axi_arvalid && !s_axi_arready && !s_axi_arlock && !ar_in_crosses;
        end
    end
    assign s_axi_arready = ar_in_ready && ar_open;

    // Carry the refusal and line-crossing tests with the read, as for writes
    // A read is refused by the mode in which it was taken, so one taken in lock mode is still
    // answered after a fault has dropped the lock.
    cpo_axi_slice #(
        .WIDTH(A_W + 4)
    ) u_ar_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(s_axi_arvalid && ar_open),
        .s_ready(ar_in_ready),
        .s_data({
            gate_discard,
            discard_parity_reg,
            ar_in_refused,
            ar_in_crosses,
            s_axi_arid,
            s_axi_araddr,
            s_axi_arlen,
            s_axi_arsize,
            s_axi_arburst,
            s_axi_arlock,
            s_axi_arcache,
            s_axi_arprot
        }),
        .m_valid(ar_valid),
        .m_ready(ar_ready),
        .m_data({ar_state, ar_refused, ar_crosses, ar_data})
    );

    wire [`CPO_FID_W-1:0] aw_id;
    wire [`CPO_ADDR_W-1:0] aw_addr;
    wire [`CPO_LEN_W-1:0] aw_len;
    wire [`CPO_SIZE_W-1:0] aw_size;
    wire [`CPO_BURST_W-1:0] aw_burst;
    wire aw_lock;
    wire [`CPO_CACHE_W-1:0] aw_cache;
    wire [`CPO_PROT_W-1:0] aw_prot;
    wire [`CPO_DATA_W-1:0] w_wdata;
    wire [`CPO_STRB_W-1:0] w_wstrb;
    wire w_wlast;

    wire aw_taken_discarding;
    wire aw_taken_parity;
    wire aw_refuse;
    wire aw_device;
    wire aw_same_line;

    assign {aw_taken_discarding, aw_taken_parity, aw_refuse, aw_device, aw_same_line} =
        aw_data[AW_W-1:A_W];
    assign {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot} =
        aw_data[A_W-1:0];
    assign {w_wdata, w_wstrb, w_wlast} = w_data;

    // Line FIFO state
    reg [PTR_W-1:0] head_reg;
    reg [PTR_W-1:0] commit_reg;
    reg [PTR_W-1:0] tail_reg;
    reg [LINES-1:0] line_valid_reg;
    reg [LINES-1:0] line_open_reg;
    reg [LINES-1:0] line_unacked_reg;
    reg [`CPO_TAG_W-1:0] line_tag_reg[0:LINES-1];
    reg discard_seen_reg;
    reg full_reg;
    wire [PTR_W-1:0] ack_ptr;
    wire [PTR_W-1:0] open_count;
    wire [PTR_W-1:0] used_count;
    wire [IDX_W-1:0] head_index;
    wire [IDX_W-1:0] tail_index;
    wire [LINES*`CPO_TAG_W-1:0] line_tag_flat;
    wire lines_clear;
    wire full;
    wire almost_full;
    wire committed_full;
    wire full_next;
    wire commit_now;
    wire discard_now;
    wire alloc;
    wire alloc_device;
    wire [`CPO_TAG_W-1:0] alloc_tag;
    wire free_go;
    wire [LINES-1:0] fwd_held_lines;
    wire read_held_issue;
    wire [LINES-1:0] read_held_map;
    wire head_held;
    wire [LINES-1:0] line_live;
    wire drain_b;

    assign head_index = head_reg[IDX_W-1:0];
    assign tail_index = tail_reg[IDX_W-1:0];
    assign open_count = tail_reg - commit_reg;
    assign used_count = tail_reg - head_reg;
    assign lines_clear = (ack_ptr == tail_reg) && !(|line_valid_reg);
    assign almost_full = used_count == LAST_LINE_COUNT;
    assign committed_full = (commit_reg - head_reg) == LINE_COUNT;
    assign full = full_reg;
    assign commit_now = epoch_commit && !gate_discard;
    assign discard_now = gate_discard && !discard_seen_reg;
    assign drain_b = m_axi_bvalid && m_axi_bready && !pass_reg;

    // Free the oldest line in the cycle its B arrives, unless a read still needs it
    // The head line's bits are looked up in the registered maps first, so the read issue,
    // which waits on the fabric's ARREADY, joins only at the last gate.
    assign head_held = fwd_held_lines[head_index] || (read_held_issue && read_held_map[head_index]);
    assign free_go = ((head_reg != ack_ptr) || drain_b) && !head_held;

    // Move the epoch pointers
    always @(posedge clk) begin
        if (!rst_n) begin
            head_reg <= {PTR_W{1'b0}};
            commit_reg <= {PTR_W{1'b0}};
            tail_reg <= {PTR_W{1'b0}};
            discard_seen_reg <= 1'b0;
            discard_parity_reg <= 1'b0;
        end else begin
            discard_seen_reg <= gate_discard;
            if (discard_now) begin
                discard_parity_reg <= !discard_parity_reg;
            end
            if (free_go) begin
                head_reg <= head_reg + 1'b1;
            end
            if (commit_now) begin
                commit_reg <= tail_reg;
            end
            if (discard_now) begin
                tail_reg <= commit_reg;
            end else if (alloc) begin
                tail_reg <= tail_reg + 1'b1;
            end
        end
    end

    // Follow the pointer moves into a registered full flag
    // The intake's acceptance reads the flag, which loads wide registers, so it comes from a flop
    // instead of a subtract of the pointers. No line is allocated while the ring is full.
    assign full_next = !free_go &&
        (discard_now ? committed_full : (full_reg || (almost_full && alloc)));

    always @(posedge clk) begin
        if (!rst_n) begin
            full_reg <= 1'b0;
        end else begin
            full_reg <= full_next;
        end
    end

    // Keep the tail as a one-hot word too
    // Allocation writes the tag of the line that this word selects, so no index decode sits
    // between the merge decision and the 256 tag registers.
    reg [LINES-1:0] tail_onehot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            tail_onehot_reg <= {{(LINES - 1) {1'b0}}, 1'b1};
        end else if (discard_now) begin
            tail_onehot_reg <= {{(LINES - 1) {1'b0}}, 1'b1} << commit_reg[IDX_W-1:0];
        end else if (alloc) begin
            tail_onehot_reg <= {tail_onehot_reg[LINES-2:0], tail_onehot_reg[LINES-1]};
        end
    end

    // Track valid, open, unacknowledged and tag per line
    // A line waits for its B from allocation until the drain's response pointer passes it. The
    // flag replaces a compare of the line against the pointers, so the reads see it from a flop.
    genvar line;
    generate
        for (line = 0; line < LINES; line = line + 1) begin : g_line
            localparam [IDX_W-1:0] LINE_INDEX = line;
            wire take = alloc && tail_onehot_reg[line];
            wire release_line = free_go && (head_index == LINE_INDEX);
            wire ack_line = drain_b && (ack_ptr[IDX_W-1:0] == LINE_INDEX);

            always @(posedge clk) begin
                if (!rst_n) begin
                    line_valid_reg[line] <= 1'b0;
                    line_open_reg[line] <= 1'b0;
                    line_unacked_reg[line] <= 1'b0;
                end else begin
                    if (take) begin
                        line_valid_reg[line] <= 1'b1;
                    end else if (release_line ||
                                 (!line_unacked_reg[line] && !fwd_held_lines[line]) ||
                                 (discard_now && line_open_reg[line])) begin
                        line_valid_reg[line] <= 1'b0;
                    end
                    if (take) begin
                        line_open_reg[line] <= 1'b1;
                    end else if (commit_now || discard_now) begin
                        line_open_reg[line] <= 1'b0;
                    end
                    if (take) begin
                        line_unacked_reg[line] <= 1'b1;
                    end else if (ack_line) begin
                        line_unacked_reg[line] <= 1'b0;
                    end
                end
            end

            always @(posedge clk) begin
                if (take) begin
                    line_tag_reg[line] <= alloc_tag;
                end
            end

            assign line_tag_flat[line*`CPO_TAG_W+:`CPO_TAG_W] = line_tag_reg[line];
            assign line_live[line] = line_valid_reg[line] && line_unacked_reg[line];
        end
    endgenerate

    // Switch between pass-through and buffering
    reg aw_routed_reg;
    reg [COUNT_W-1:0] route_count_reg;
    reg [COUNT_W-1:0] wr_count_reg;
    wire pass_idle;
    wire intake_busy;
    wire drain_busy;
    wire buffer_idle;

    assign pass_idle = (wr_count_reg == {COUNT_W{1'b0}}) && (route_count_reg == {COUNT_W{1'b0}}) &&
        !aw_routed_reg;
    assign buffer_idle = lines_clear && !intake_busy && !drain_busy;
    assign aw_open = pass_reg || lock_active || gate_discard;

    always @(posedge clk) begin
        if (!rst_n) begin
            pass_reg <= 1'b1;
        end else if (pass_reg) begin
            pass_reg <= !((lock_active || gate_discard) && pass_idle);
        end else begin
            pass_reg <= !lock_active && !gate_discard && buffer_idle;
        end
    end

    // Pass writes through
    wire aw_push;
    wire pass_aw_valid;
    wire pass_aw_go;
    wire pass_w_valid;
    wire pass_w_last_go;
    wire pass_b_go;
    wire b_in_ready;

    assign aw_push = pass_reg && !lock_active && !gate_discard && aw_valid && !aw_routed_reg &&
        (route_count_reg != ROUTE_MAX);
    assign pass_aw_valid = pass_reg && aw_valid && (aw_routed_reg || aw_push);
    assign pass_aw_go = pass_aw_valid && m_axi_awready;
    assign pass_w_valid = pass_reg && w_valid && (route_count_reg != {COUNT_W{1'b0}});
    assign pass_w_last_go = pass_w_valid && m_axi_wready && w_wlast;
    assign pass_b_go = pass_reg && m_axi_bvalid && b_in_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_routed_reg <= 1'b0;
            route_count_reg <= {COUNT_W{1'b0}};
            wr_count_reg <= {COUNT_W{1'b0}};
        end else begin
            if (pass_aw_go) begin
                aw_routed_reg <= 1'b0;
            end else if (aw_push) begin
                aw_routed_reg <= 1'b1;
            end
            route_count_reg <= route_count_reg + {{(COUNT_W - 1) {1'b0}}, aw_push} -
                {{(COUNT_W - 1) {1'b0}}, pass_w_last_go};
            wr_count_reg <= wr_count_reg + {{(COUNT_W - 1) {1'b0}}, pass_aw_go} -
                {{(COUNT_W - 1) {1'b0}}, pass_b_go};
        end
    end

    // Take writes into the buffer
    wire intake_aw_ready;
    wire intake_w_ready;
    wire intake_prot_error;
    wire ram_wr_en;
    wire [IDX_W-1:0] ram_wr_index;
    wire [`CPO_LINE_BITS-1:0] data_wr_data;
    wire [`CPO_LINE_BITS-1:0] data_wr_mask;
    wire [`CPO_LINE_BYTES-1:0] valid_wr_data;
    wire [`CPO_LINE_BYTES-1:0] valid_wr_mask;
    wire attr_wr_en;
    wire [ATTR_W-1:0] attr_wr_data;
    wire [`CPO_FID_W-1:0] intake_b_id;
    wire [`CPO_RESP_W-1:0] intake_b_resp;
    wire intake_b_valid;

    cpo_gate_intake #(
        .LINES(LINES)
    ) u_intake (
        .clk(clk),
        .rst_n(rst_n),
        .aw_valid(aw_valid),
        .aw_ready(intake_aw_ready),
        .aw_id(aw_id),
        .aw_addr(aw_addr),
        .aw_len(aw_len),
        .aw_size(aw_size),
        .aw_burst(aw_burst),
        .aw_cache(aw_cache),
        .aw_prot(aw_prot),
        .aw_refuse(aw_refuse),
        .aw_device(aw_device),
        .aw_same_line(aw_same_line),
        .w_valid(w_valid),
        .w_ready(intake_w_ready),
        .w_data(w_wdata),
        .w_strb(w_wstrb),
        .w_last(w_wlast),
        .enable(!pass_reg),
        .aw_drop(aw_taken_discarding || (aw_taken_parity != discard_parity_reg)),
        .commit_now(commit_now),
        .discard_now(discard_now),
        .full(full),
        .tail_index(tail_index),
        .alloc(alloc),
        .alloc_tag(alloc_tag),
        .alloc_device(alloc_device),
        .busy(intake_busy),
        .prot_error(intake_prot_error),
        .ram_wr_en(ram_wr_en),
        .ram_wr_index(ram_wr_index),
        .data_wr_data(data_wr_data),
        .data_wr_mask(data_wr_mask),
        .valid_wr_data(valid_wr_data),
        .valid_wr_mask(valid_wr_mask),
        .attr_wr_en(attr_wr_en),
        .attr_wr_data(attr_wr_data),
        .b_id(intake_b_id),
        .b_resp(intake_b_resp),
        .b_valid(intake_b_valid),
        .b_ready(b_in_ready && !pass_reg)
    );

    assign aw_ready = pass_reg ? pass_aw_go : intake_aw_ready;
    assign w_ready  = pass_reg ? (pass_w_valid && m_axi_wready) : intake_w_ready;

    // Bank the line arrays by index bit 0
    wire drain_rd_en;
    wire [IDX_W-1:0] drain_rd_index;
    wire job_rd_en;
    wire [IDX_W-1:0] job_rd_index;
    reg drain_bank_reg;
    reg job_bank_reg;
    wire [`CPO_LINE_BITS-1:0] bank_data[0:1];
    wire [`CPO_LINE_BYTES-1:0] bank_valid[0:1];
    wire [ATTR_W-1:0] attr_rd_data;

    genvar bank;
    generate
        for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
            wire drain_here = drain_rd_en && (drain_rd_index[0] == bank);
            wire job_here = job_rd_en && (job_rd_index[0] == bank);
            wire write_here = ram_wr_en && (ram_wr_index[0] == bank);
            wire [ROW_W-1:0] drain_row = drain_rd_index[IDX_W-1:1];
            wire [ROW_W-1:0] job_row = job_rd_index[IDX_W-1:1];
            wire [ROW_W-1:0] read_row = drain_here ? drain_row : job_row;

            cpo_ram_1r1w #(
                .DEPTH(BANK_LINES),
                .WIDTH(`CPO_LINE_BITS)
            ) u_data (
                .clk(clk),
                .wr_en(write_here),
                .wr_addr(ram_wr_index[IDX_W-1:1]),
                .wr_data(data_wr_data),
                .wr_mask(data_wr_mask),
                .rd_en(drain_here || job_here),
                .rd_addr(read_row),
                .rd_data(bank_data[bank])
            );

            cpo_ram_1r1w #(
                .DEPTH(BANK_LINES),
                .WIDTH(`CPO_LINE_BYTES)
            ) u_valid (
                .clk(clk),
                .wr_en(write_here),
                .wr_addr(ram_wr_index[IDX_W-1:1]),
                .wr_data(valid_wr_data),
                .wr_mask(valid_wr_mask),
                .rd_en(drain_here || job_here),
                .rd_addr(read_row),
                .rd_data(bank_valid[bank])
            );
        end
    endgenerate

    cpo_ram_1r1w #(
        .DEPTH(LINES),
        .WIDTH(ATTR_W)
    ) u_attr (
        .clk(clk),
        .wr_en(attr_wr_en),
        .wr_addr(ram_wr_index),
        .wr_data(attr_wr_data),
        .wr_mask({ATTR_W{1'b1}}),
        .rd_en(drain_rd_en),
        .rd_addr(drain_rd_index),
        .rd_data(attr_rd_data)
    );

    // Remember which bank each reader used
    always @(posedge clk) begin
        if (!rst_n) begin
            drain_bank_reg <= 1'b0;
            job_bank_reg   <= 1'b0;
        end else begin
            if (drain_rd_en) begin
                drain_bank_reg <= drain_rd_index[0];
            end
            if (job_rd_en) begin
                job_bank_reg <= job_rd_index[0];
            end
        end
    end

    // Drain committed lines
    wire [`CPO_FID_W-1:0] drain_awid;
    wire [`CPO_ADDR_W-1:0] drain_awaddr;
    wire [`CPO_LEN_W-1:0] drain_awlen;
    wire [`CPO_SIZE_W-1:0] drain_awsize;
    wire [`CPO_BURST_W-1:0] drain_awburst;
    wire drain_awlock;
    wire [`CPO_CACHE_W-1:0] drain_awcache;
    wire [`CPO_PROT_W-1:0] drain_awprot;
    wire drain_awvalid;
    wire [`CPO_DATA_W-1:0] drain_wdata;
    wire [`CPO_STRB_W-1:0] drain_wstrb;
    wire drain_wlast;
    wire drain_wvalid;
    wire drain_write_error;

    cpo_gate_drain #(
        .LINES(LINES)
    ) u_drain (
        .clk(clk),
        .rst_n(rst_n),
        .commit_ptr(commit_reg),
        .ack_ptr(ack_ptr),
        .busy(drain_busy),
        .rd_en(drain_rd_en),
        .rd_index(drain_rd_index),
        .rd_data(bank_data[drain_bank_reg]),
        .rd_valid(bank_valid[drain_bank_reg]),
        .rd_attr(attr_rd_data),
        .m_axi_awid(drain_awid),
        .m_axi_awaddr(drain_awaddr),
        .m_axi_awlen(drain_awlen),
        .m_axi_awsize(drain_awsize),
        .m_axi_awburst(drain_awburst),
        .m_axi_awlock(drain_awlock),
        .m_axi_awcache(drain_awcache),
        .m_axi_awprot(drain_awprot),
        .m_axi_awvalid(drain_awvalid),
        .m_axi_awready(m_axi_awready && !pass_reg),
        .m_axi_wdata(drain_wdata),
        .m_axi_wstrb(drain_wstrb),
        .m_axi_wlast(drain_wlast),
        .m_axi_wvalid(drain_wvalid),
        .m_axi_wready(m_axi_wready && !pass_reg),
        .b_valid(drain_b),
        .b_error(m_axi_bresp[1]),
        .write_error(drain_write_error)
    );

    // Drive the fabric write channels
    assign m_axi_awvalid = pass_reg ? pass_aw_valid : drain_awvalid;
    assign m_axi_awid = pass_reg ? aw_id : drain_awid;
    assign m_axi_awaddr = pass_reg ? aw_addr : drain_awaddr;
    assign m_axi_awlen = pass_reg ? aw_len : drain_awlen;
    assign m_axi_awsize = pass_reg ? aw_size : drain_awsize;
    assign m_axi_awburst = pass_reg ? aw_burst : drain_awburst;
    assign m_axi_awlock = pass_reg ? aw_lock : drain_awlock;
    assign m_axi_awcache = pass_reg ? aw_cache : drain_awcache;
    assign m_axi_awprot = pass_reg ? aw_prot : drain_awprot;
    assign m_axi_wvalid = pass_reg ? pass_w_valid : drain_wvalid;
    assign m_axi_wdata = pass_reg ? w_wdata : drain_wdata;
    assign m_axi_wstrb = pass_reg ? w_wstrb : drain_wstrb;
    assign m_axi_wlast = pass_reg ? w_wlast : drain_wlast;

    // Write responses to the pair

    cpo_axi_slice #(
        .WIDTH(`CPO_FID_W + `CPO_RESP_W)
    ) u_b_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(pass_reg ? m_axi_bvalid : intake_b_valid),
        .s_ready(b_in_ready),
        .s_data(pass_reg ? {m_axi_bid, m_axi_bresp} : {intake_b_id, intake_b_resp}),
        .m_valid(s_axi_bvalid),
        .m_ready(s_axi_bready),
        .m_data({s_axi_bid, s_axi_bresp})
    );

    assign m_axi_bready = port_open_reg && (!pass_reg || b_in_ready);

    // Match reads against the lines
    wire job_free;
    wire job_alloc;
    wire [`CPO_FID_W-1:0] job_id;
    wire [LINES-1:0] job_map;
    wire [5:0] job_offset;
    wire [`CPO_LEN_W-1:0] job_len;
    wire [`CPO_SIZE_W-1:0] job_size;
    wire [`CPO_BURST_W-1:0] job_burst;
    wire answer_busy;
    wire read_answer_load;
    wire [`CPO_FID_W-1:0] read_answer_id;
    wire [`CPO_LEN_W-1:0] read_answer_len;
    wire slot_free;
    wire slot_load;
    wire [A_W-1:0] slot_data;
    wire [1:0] slot_state;
    wire slot_ar_valid;
    wire [A_W-1:0] slot_ar_data;
    wire slot_ar_ready;
    wire slot_issue_locked;
    wire read_prot_error;
    wire dev_answer;
    wire [`CPO_FID_W-1:0] dev_answer_id;
    wire [`CPO_LEN_W-1:0] dev_answer_len;

    cpo_gate_read #(
        .LINES(LINES)
    ) u_read (
        .clk(clk),
        .rst_n(rst_n),
        .ar_valid(ar_valid),
        .ar_ready(ar_ready),
        .ar_data(ar_data),
        .ar_state(ar_state),
        .refuse(ar_refused),
        .ar_crosses(ar_crosses),
        .lock_active(lock_active),
        .pipe_mode(lock_active || !pass_reg),
        .line_tag(line_tag_flat),
        .line_valid(line_valid_reg),
        .line_live(line_live),
        .held_issue(read_held_issue),
        .held_map(read_held_map),
        .job_free(job_free),
        .job_alloc(job_alloc),
        .job_id(job_id),
        .job_map(job_map),
        .job_offset(job_offset),
        .job_len(job_len),
        .job_size(job_size),
        .job_burst(job_burst),
        .answer_busy(answer_busy || dev_answer),
        .answer_load(read_answer_load),
        .answer_id(read_answer_id),
        .answer_len(read_answer_len),
        .slot_free(slot_free),
        .slot_load(slot_load),
        .slot_data(slot_data),
        .slot_state(slot_state),
        .slot_ar_valid(slot_ar_valid),
        .slot_ar_data(slot_ar_data),
        .slot_ar_ready(slot_ar_ready),
        .slot_issue_locked(slot_issue_locked),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock(m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot(m_axi_arprot),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready)
    );

    // Sample the log's room at the boundary
    // The room comes late through the log's own logic, so the slot acts on it a cycle late. Room
    // only shrinks once a device read that this gate issued reaches the log, and the slot holds
    // its next read at least skew + 4 cycles in lock.
    reg log_room_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            log_room_reg <= 1'b0;
        end else begin
            log_room_reg <= log_room;
        end
    end

    // Hold device reads behind older writes
    // The slot sees the writes a cycle late, so its release does not run from the line pointers
    // and the intake into the read pipeline's wide loads. The lag can only let a younger write
    // pass, because every older write was already in the gate in the cycle before.
    reg writes_clear_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            writes_clear_reg <= 1'b0;
        end else begin
            writes_clear_reg <= lines_clear && !intake_busy;
        end
    end

    cpo_gate_dev u_dev (
        .clk(clk),
        .rst_n(rst_n),
        .load(slot_load),
        .load_data(slot_data),
        .load_discarding(slot_state[1]),
        .load_parity(slot_state[0]),
        .slot_free(slot_free),
        .lock_active(lock_active),
        .cfg_skew(cfg_skew),
        .gate_discard(gate_discard),
        .discard_parity(discard_parity_reg),
        .log_room(log_room_reg),
        .writes_clear(writes_clear_reg),
        .ar_valid(slot_ar_valid),
        .ar_data(slot_ar_data),
        .ar_ready(slot_ar_ready),
        .issue_locked(slot_issue_locked),
        .answer_busy(answer_busy),
        .answer(dev_answer),
        .answer_id(dev_answer_id),
        .answer_len(dev_answer_len)
    );

    // Register the fabric's read data, so RREADY does not follow the ID of the same cycle
    wire [`CPO_FID_W-1:0] r_in_id;
    wire [`CPO_DATA_W-1:0] r_in_data;
    wire [`CPO_RESP_W-1:0] r_in_resp;
    wire r_in_last;
    wire r_in_valid;
    wire r_in_ready;

    cpo_axi_slice #(
        .WIDTH(RD_W)
    ) u_r_in_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(m_axi_rvalid),
        .s_ready(m_axi_rready),
        .s_data({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
        .m_valid(r_in_valid),
        .m_ready(r_in_ready),
        .m_data({r_in_id, r_in_data, r_in_resp, r_in_last})
    );

    // Forward gated bytes into read data
    wire [`CPO_FID_W-1:0] r_out_id;
    wire [`CPO_DATA_W-1:0] r_out_data;
    wire [`CPO_RESP_W-1:0] r_out_resp;
    wire r_out_last;
    wire r_out_valid;
    wire r_out_ready;

    cpo_gate_fwd #(
        .LINES(LINES)
    ) u_fwd (
        .clk(clk),
        .rst_n(rst_n),
        .head_index(head_index),
        .line_valid(line_valid_reg),
        .held_lines(fwd_held_lines),
        .job_alloc(job_alloc),
        .job_id(job_id),
        .job_map(job_map),
        .job_offset(job_offset),
        .job_len(job_len),
        .job_size(job_size),
        .job_burst(job_burst),
        .job_free(job_free),
        .ar_issue(m_axi_arvalid && m_axi_arready),
        .ar_issue_id(m_axi_arid),
        .answer_load(dev_answer || read_answer_load),
        .answer_id(dev_answer ? dev_answer_id : read_answer_id),
        .answer_len(dev_answer ? dev_answer_len : read_answer_len),
        .answer_resp(dev_answer ? `CPO_RESP_OKAY : `CPO_RESP_SLVERR),
        .answer_busy(answer_busy),
        .drain_rd_en(drain_rd_en),
        .drain_rd_bank(drain_rd_index[0]),
        .rd_en(job_rd_en),
        .rd_index(job_rd_index),
        .rd_data(bank_data[job_bank_reg]),
        .rd_valid(bank_valid[job_bank_reg]),
        .m_axi_rid(r_in_id),
        .m_axi_rdata(r_in_data),
        .m_axi_rresp(r_in_resp),
        .m_axi_rlast(r_in_last),
        .m_axi_rvalid(r_in_valid),
        .m_axi_rready(r_in_ready),
        .out_id(r_out_id),
        .out_data(r_out_data),
        .out_resp(r_out_resp),
        .out_last(r_out_last),
        .out_valid(r_out_valid),
        .out_ready(r_out_ready)
    );

    cpo_axi_slice #(
        .WIDTH(RD_W)
    ) u_r_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(r_out_valid),
        .s_ready(r_out_ready),
        .s_data({r_out_id, r_out_data, r_out_resp, r_out_last}),
        .m_valid(s_axi_rvalid),
        .m_ready(s_axi_rready),
        .m_data({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
    );

    // Convert the watermark to lines at entry
    // The factor 1311 / 2^17 replaces a divide by 100 and is exact from 25 to 100 percent.
    reg [PTR_W-1:0] wmark_lines_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [PRODUCT_W-1:0] wmark_product;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PTR_W-1:0] wmark_lines;

    assign wmark_product = {{(PRODUCT_W - `CPO_WMARK_W) {1'b0}}, cfg_wmark} * WMARK_FACTOR;
    assign wmark_lines   = wmark_product[WMARK_SHIFT+:PTR_W];

    // Convert a cycle after the load, when the register file's active copy holds the new value
    reg wmark_load_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            wmark_load_reg <= 1'b0;
        end else begin
            wmark_load_reg <= cfg_load;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            wmark_lines_reg <= OPEN_LIMIT;
        end else if (wmark_load_reg) begin
            wmark_lines_reg <= (wmark_lines == {PTR_W{1'b0}}) ? {{(PTR_W - 1) {1'b0}}, 1'b1} :
                wmark_lines;
        end
    end

    // Request checkpoints
    reg device_write_reg;
    reg device_read_reg;
    reg [`CPO_SKEW_W:0] device_read_age_reg;
    reg ckpt_req_reg;
    wire device_read_taken;
    wire device_read_due;

    // Time a held device read from the cycle its AR is taken
    assign device_read_due = device_read_reg && (device_read_age_reg == AGE_ZERO) &&
        (commit_reg != tail_reg);
    // Refuse in lock mode and in discard state, once, when the read is taken
    assign ar_in_refused = (lock_active || gate_discard) && (ar_in_crosses || s_axi_arlock ||
        (!s_axi_arcache[`CPO_CACHE_MODIFIABLE] && (s_axi_arlen != {`CPO_LEN_W{1'b0}})));
    assign device_read_taken = s_axi_arvalid && s_axi_arready && lock_active &&
        !s_axi_arcache[`CPO_CACHE_MODIFIABLE] && !ar_in_refused;
    assign read_prot_error = s_axi_arvalid && s_axi_arready && ar_in_refused;

    always @(posedge clk) begin
        if (!rst_n) begin
            device_write_reg <= 1'b0;
            device_read_reg <= 1'b0;
            device_read_age_reg <= AGE_ZERO;
            ckpt_req_reg <= 1'b0;
        end else begin
            if (device_read_taken) begin
                device_read_reg <= 1'b1;
                device_read_age_reg <= {1'b0, cfg_skew} + FLAG_LATENCY;
            end else begin
                if ((slot_ar_valid && slot_ar_ready) || dev_answer) begin
                    device_read_reg <= 1'b0;
                end
                if (device_read_age_reg != AGE_ZERO) begin
                    device_read_age_reg <= device_read_age_reg - 1'b1;
                end
            end
            if (alloc && alloc_device) begin
                device_write_reg <= 1'b1;
            end else if (commit_now || discard_now) begin
                device_write_reg <= 1'b0;
            end
            ckpt_req_reg <= lock_active && !gate_discard &&
                ((open_count >= wmark_lines_reg) || (open_count >= OPEN_LIMIT) ||
                 device_write_reg || device_read_due);
        end
    end

    // Pulse once per refused access
    reg [2:0] prot_pending_reg;
    reg prot_error_reg;
    wire [3:0] prot_total;

    assign prot_total = {1'b0, prot_pending_reg} + {3'd0, intake_prot_error} +
        {3'd0, read_prot_error};

    always @(posedge clk) begin
        if (!rst_n) begin
            prot_error_reg <= 1'b0;
        end else begin
            prot_error_reg <= prot_total != 4'd0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            prot_pending_reg <= 3'd0;
        end else if (prot_total > PROT_PENDING_MAX) begin
            prot_pending_reg <= PROT_PENDING_MAX[2:0];
        end else if (prot_total != 4'd0) begin
            prot_pending_reg <= prot_total[2:0] - 3'd1;
        end
    end

    // Report status
    reg write_error_reg;
    reg empty_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            write_error_reg <= 1'b0;
            empty_reg <= 1'b1;
        end else begin
            write_error_reg <= drain_write_error;
            empty_reg <= lines_clear;
        end
    end

    assign gate_prot_error = prot_error_reg;
    assign gate_write_error = write_error_reg;
    assign gate_ckpt_req = ckpt_req_reg;
    assign gate_open_busy = commit_reg != tail_reg;
    assign gate_empty = empty_reg;

endmodule
