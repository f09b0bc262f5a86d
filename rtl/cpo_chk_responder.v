// Checker request tracker and responder

`include "cpo_defs.vh"

module cpo_chk_responder #(
    parameter ID_W   = `CPO_ID_W,
    parameter LEN_W  = `CPO_LEN_W,
    parameter READS  = 64,
    parameter WRITES = 64
) (
    input wire clk,
    input wire rst_n,
    input wire track,
    input wire cut,

    // Requests accepted at the checker's port
    input wire aw_accept,
    input wire [ID_W-1:0] aw_id,
    input wire w_last_accept,
    input wire ar_accept,
    input wire [ID_W-1:0] ar_id,
    input wire [LEN_W-1:0] ar_len,

    // Responses the checker took from the delay line
    input wire line_b_accept,
    input wire [ID_W-1:0] line_b_id,
    input wire line_r_accept,
    input wire [ID_W-1:0] line_r_id,
    input wire line_r_last,

    // Responder
    output wire aw_room,
    output wire ar_room,
    output wire resp_bvalid,
    output wire [ID_W-1:0] resp_bid,
    input wire resp_bready,
    output wire resp_rvalid,
    output wire [ID_W-1:0] resp_rid,
    output wire resp_rlast,
    input wire resp_rready,
    output wire outstanding
);

    localparam IDS = 1 << ID_W;
    localparam ENTRY_W = $clog2(READS);
    localparam COUNT_W = $clog2(WRITES + 1);
    localparam BALANCE_W = COUNT_W + 1;
    localparam QUEUE_PTR_W = $clog2(WRITES);
    localparam integer QUEUE_LAST_INDEX = WRITES - 1;
    localparam [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_LAST_INDEX[QUEUE_PTR_W-1:0];
    localparam [COUNT_W-1:0] QUEUE_FULL = WRITES;

    // Write queue, AW IDs waiting for their last W beat
    reg [ID_W-1:0] queue_id_mem[0:WRITES-1];
    reg [QUEUE_PTR_W-1:0] queue_rd_reg;
    reg [QUEUE_PTR_W-1:0] queue_rd_next;
    reg [QUEUE_PTR_W-1:0] queue_wr_reg;
    reg [QUEUE_PTR_W-1:0] queue_wr_next;
    reg [COUNT_W-1:0] queue_count_reg;
    reg [COUNT_W-1:0] queue_count_next;
    reg [COUNT_W-1:0] w_ahead_reg;
    reg [COUNT_W-1:0] w_ahead_next;

    // Responder outputs
    reg resp_bvalid_reg;
    reg resp_bvalid_next;
    reg [ID_W-1:0] resp_bid_reg;
    reg [ID_W-1:0] resp_bid_next;
    reg resp_rvalid_reg;
    reg resp_rvalid_next;
    reg [ID_W-1:0] resp_rid_reg;
    reg [ID_W-1:0] resp_rid_next;
    reg resp_rlast_reg;
    reg resp_rlast_next;
    reg select_valid_reg;
    reg select_valid_next;
    reg [ID_W-1:0] select_id_reg;
    reg [ID_W-1:0] select_id_next;

    // Per-ID and per-entry state
    wire [IDS-1:0] write_open_any;
    wire [IDS-1:0] write_ready_any;
    wire [IDS-1:0] read_open;
    wire [ENTRY_W-1:0] read_head[0:IDS-1];
    wire [ENTRY_W-1:0] read_tail[0:IDS-1];
    wire [READS-1:0] entry_busy;
    wire [LEN_W-1:0] entry_len[0:READS-1];
    wire [ENTRY_W-1:0] entry_link[0:READS-1];

    wire queue_full;
    wire queue_empty;
    wire aw_add;
    wire w_last;
    wire w_done;
    wire [ID_W-1:0] w_done_id;

    wire b_pick_any;
    wire [ID_W-1:0] b_pick_id;
    wire resp_b_launch;
    wire b_take;
    wire [ID_W-1:0] b_take_id;
    wire b_take_hit;

    wire entry_free_any;
    wire [ENTRY_W-1:0] alloc_entry;
    wire ar_add;
    wire [ENTRY_W-1:0] ar_tail;
    wire ar_list_open;

    wire r_pick_any;
    wire [ID_W-1:0] r_pick_id;
    wire resp_r_launch;
    wire r_take;
    wire [ID_W-1:0] r_take_id;
    wire r_take_hit;
    wire [ENTRY_W-1:0] r_take_head;
    wire [LEN_W-1:0] r_take_remaining;
    wire [ENTRY_W-1:0] r_take_link;
    wire r_take_final;
    wire r_pop;

    // Queue AW IDs in acceptance order
    assign queue_full = (queue_count_reg == QUEUE_FULL);
    assign queue_empty = (queue_count_reg == {COUNT_W{1'b0}});
    assign aw_add = track & aw_accept & ~queue_full;
    assign w_last = track & w_last_accept;

    // Complete the oldest AW once a last W beat is available
    // W may run ahead of its AW. Completed bursts are counted until their AW arrives.
    assign w_done = ~queue_empty & ((w_ahead_reg != {COUNT_W{1'b0}}) | w_last);
    assign w_done_id = queue_id_mem[queue_rd_reg];

    always @* begin
        queue_wr_next = queue_wr_reg;
        queue_rd_next = queue_rd_reg;
        queue_count_next = queue_count_reg;
        w_ahead_next = w_ahead_reg;
        if (aw_add) begin
            queue_wr_next = (queue_wr_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_wr_reg + 1'b1;
        end
        if (w_done) begin
            queue_rd_next = (queue_rd_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_rd_reg + 1'b1;
        end
        queue_count_next = queue_count_reg + {{(COUNT_W - 1) {1'b0}}, aw_add}
            - {{(COUNT_W - 1) {1'b0}}, w_done};
        w_ahead_next = w_ahead_reg + {{(COUNT_W - 1) {1'b0}}, w_last}
            - {{(COUNT_W - 1) {1'b0}}, w_done};
    end

    always @(posedge clk) begin
        if (!rst_n || !track) begin
            queue_wr_reg <= {QUEUE_PTR_W{1'b0}};
            queue_rd_reg <= {QUEUE_PTR_W{1'b0}};
            queue_count_reg <= {COUNT_W{1'b0}};
            w_ahead_reg <= {COUNT_W{1'b0}};
        end else begin
            queue_wr_reg <= queue_wr_next;
            queue_rd_reg <= queue_rd_next;
            queue_count_reg <= queue_count_next;
            w_ahead_reg <= w_ahead_next;
        end
    end

    always @(posedge clk) begin
        if (aw_add) begin
            queue_id_mem[queue_wr_reg] <= aw_id;
        end
    end

    // Select the B source
    cpo_pick_lowest #(
        .WIDTH(IDS)
    ) u_pick_write (
        .flags(write_ready_any),
        .any  (b_pick_any),
        .index(b_pick_id)
    );

    assign resp_b_launch = track & cut & b_pick_any & (~resp_bvalid_reg | resp_bready);
    assign b_take = cut ? resp_b_launch : line_b_accept;
    assign b_take_id = cut ? b_pick_id : line_b_id;

    // Ignore a delay-line B that answers nothing the checker has open
    assign b_take_hit = track & b_take & write_open_any[b_take_id];

    // Allocate a read entry
    cpo_pick_lowest #(
        .WIDTH(READS)
    ) u_pick_entry (
        .flags(~entry_busy),
        .any  (entry_free_any),
        .index(alloc_entry)
    );

    assign ar_add = track & ar_accept & entry_free_any;
    assign ar_tail = read_tail[ar_id];
    assign ar_list_open = read_open[ar_id];

    // Select the R source
    cpo_pick_lowest #(
        .WIDTH(IDS)
    ) u_pick_read (
        .flags(read_open),
        .any  (r_pick_any),
        .index(r_pick_id)
    );

    assign resp_r_launch = track & cut & select_valid_reg & (~resp_rvalid_reg | resp_rready);
    assign r_take = cut ? resp_r_launch : line_r_accept;
    assign r_take_id = cut ? select_id_reg : line_r_id;
    assign r_take_hit = track & r_take & read_open[r_take_id];

    // Count the beat against the head burst of its ID
    // A delay-line RLAST also ends the burst, because the checker takes it as the end.
    assign r_take_head = read_head[r_take_id];
    assign r_take_remaining = entry_len[r_take_head];
    assign r_take_link = entry_link[r_take_head];
    assign r_take_final = (r_take_remaining == {LEN_W{1'b0}}) | (~cut & line_r_last);
    assign r_pop = r_take_hit & r_take_final;

    // Per-ID write balance and read list
    genvar id;
    generate
        for (id = 0; id < IDS; id = id + 1) begin : g_id
            localparam [ID_W-1:0] ID_VALUE = id;

            reg [COUNT_W-1:0] open_reg;
            reg [BALANCE_W-1:0] ready_reg;
            reg list_open_reg;
            reg [ENTRY_W-1:0] head_reg;
            reg [ENTRY_W-1:0] tail_reg;

            wire add_here;
            wire done_here;
            wire take_here;
            wire [COUNT_W-1:0] open_next;
            wire [BALANCE_W-1:0] ready_next;
            wire append_here;
            wire pop_here;
            wire empties;
            wire list_open_next;
            wire [ENTRY_W-1:0] head_next;
            wire [ENTRY_W-1:0] tail_next;

            // Count AWs without B, and AWs whose W is complete less Bs given
            // The balance goes negative when the delay line answers before the checker's last
            // W beat, which keeps a second B from being made for that AW.
            assign add_here = aw_add & (aw_id == ID_VALUE);
            assign done_here = w_done & (w_done_id == ID_VALUE);
            assign take_here = b_take_hit & (b_take_id == ID_VALUE);
            assign open_next = open_reg + {{(COUNT_W - 1) {1'b0}}, add_here}
                - {{(COUNT_W - 1) {1'b0}}, take_here};
            assign ready_next = ready_reg + {{(BALANCE_W - 1) {1'b0}}, done_here}
                - {{(BALANCE_W - 1) {1'b0}}, take_here};

            // Link reads of one ID in order
            assign append_here = ar_add & (ar_id == ID_VALUE);
            assign pop_here = r_pop & (r_take_id == ID_VALUE);
            assign empties = pop_here & (head_reg == tail_reg);
            assign list_open_next = append_here | (list_open_reg & ~empties);
            assign head_next = (append_here & (~list_open_reg | empties)) ? alloc_entry
                : pop_here ? r_take_link : head_reg;
            assign tail_next = append_here ? alloc_entry : tail_reg;

            always @(posedge clk) begin
                if (!rst_n || !track) begin
                    open_reg <= {COUNT_W{1'b0}};
                    ready_reg <= {BALANCE_W{1'b0}};
                    list_open_reg <= 1'b0;
                    head_reg <= {ENTRY_W{1'b0}};
                    tail_reg <= {ENTRY_W{1'b0}};
                end else begin
                    open_reg <= open_next;
                    ready_reg <= ready_next;
                    list_open_reg <= list_open_next;
                    head_reg <= head_next;
                    tail_reg <= tail_next;
                end
            end

            assign write_open_any[id] = (open_reg != {COUNT_W{1'b0}});
            assign write_ready_any[id] = ~ready_reg[BALANCE_W-1] & (ready_reg != {BALANCE_W{1'b0}});
            assign read_open[id] = list_open_reg;
            assign read_head[id] = head_reg;
            assign read_tail[id] = tail_reg;
        end
    endgenerate

    // Read table entries
    genvar entry;
    generate
        for (entry = 0; entry < READS; entry = entry + 1) begin : g_entry
            localparam [ENTRY_W-1:0] ENTRY_VALUE = entry;

            reg busy_reg;
            reg [LEN_W-1:0] len_reg;
            reg [ENTRY_W-1:0] link_reg;

            wire alloc_here;
            wire step_here;
            wire free_here;
            wire link_here;

            assign alloc_here = ar_add & (alloc_entry == ENTRY_VALUE);
            assign step_here  = r_take_hit & ~r_take_final & (r_take_head == ENTRY_VALUE);
            assign free_here  = r_pop & (r_take_head == ENTRY_VALUE);
            assign link_here  = ar_add & ar_list_open & (ar_tail == ENTRY_VALUE);

            always @(posedge clk) begin
                if (!rst_n || !track) begin
                    busy_reg <= 1'b0;
                end else begin
                    busy_reg <= (busy_reg | alloc_here) & ~free_here;
                end
            end

            // Store beats still owed and the next entry of the same ID
            always @(posedge clk) begin
                if (alloc_here) begin
                    len_reg <= ar_len;
                end else if (step_here) begin
                    len_reg <= len_reg - 1'b1;
                end
                if (link_here) begin
                    link_reg <= alloc_entry;
                end
            end

            assign entry_busy[entry] = busy_reg;
            assign entry_len[entry]  = len_reg;
            assign entry_link[entry] = link_reg;
        end
    endgenerate

    // Answer one B a cycle
    always @* begin
        resp_bvalid_next = resp_bvalid_reg & ~resp_bready;
        resp_bid_next = resp_bid_reg;
        if (resp_b_launch) begin
            resp_bvalid_next = 1'b1;
            resp_bid_next = b_pick_id;
        end
    end

    // Stay on one ID until its burst ends
    always @* begin
        select_valid_next = select_valid_reg;
        select_id_next = select_id_reg;
        if (resp_r_launch && r_take_final) begin
            select_valid_next = 1'b0;
        end else if (!select_valid_reg && r_pick_any) begin
            select_valid_next = 1'b1;
            select_id_next = r_pick_id;
        end
    end

    // Answer one R beat a cycle
    always @* begin
        resp_rvalid_next = resp_rvalid_reg & ~resp_rready;
        resp_rid_next = resp_rid_reg;
        resp_rlast_next = resp_rlast_reg;
        if (resp_r_launch) begin
            resp_rvalid_next = 1'b1;
            resp_rid_next = select_id_reg;
            resp_rlast_next = r_take_final;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || !track || !cut) begin
            resp_bvalid_reg <= 1'b0;
            resp_bid_reg <= {ID_W{1'b0}};
            resp_rvalid_reg <= 1'b0;
            resp_rid_reg <= {ID_W{1'b0}};
            resp_rlast_reg <= 1'b0;
            select_valid_reg <= 1'b0;
            select_id_reg <= {ID_W{1'b0}};
        end else begin
            resp_bvalid_reg <= resp_bvalid_next;
            resp_bid_reg <= resp_bid_next;
            resp_rvalid_reg <= resp_rvalid_next;
            resp_rid_reg <= resp_rid_next;
            resp_rlast_reg <= resp_rlast_next;
            select_valid_reg <= select_valid_next;
            select_id_reg <= select_id_next;
        end
    end

    assign aw_room = ~queue_full;
    assign ar_room = entry_free_any;
    assign resp_bvalid = resp_bvalid_reg;
    assign resp_bid = resp_bid_reg;
    assign resp_rvalid = resp_rvalid_reg;
    assign resp_rid = resp_rid_reg;
    assign resp_rlast = resp_rlast_reg;
    assign outstanding = (|write_open_any) | (|read_open) | ~queue_empty
        | resp_bvalid_reg | resp_rvalid_reg;

endmodule
