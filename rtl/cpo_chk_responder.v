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
    localparam PICK_GROUP = (IDS >= 8) ? 8 : IDS;
    localparam PICK_GROUPS = IDS / PICK_GROUP;
    localparam ENTRY_W = $clog2(READS);
    localparam FREE_W = $clog2(READS + 1);
    localparam integer FREE_LAST_INDEX = READS - 1;
    localparam [ENTRY_W-1:0] FREE_LAST = FREE_LAST_INDEX[ENTRY_W-1:0];
    localparam [FREE_W-1:0] FREE_ALL = READS;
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
    reg [ID_W-1:0] head_id;
    reg [IDS-1:0] head_hot_reg;
    reg [IDS-1:0] head_hot_next;

    // Free read entries, oldest first
    reg [ENTRY_W-1:0] free_mem[0:READS-1];
    reg [ENTRY_W-1:0] free_rd_reg;
    reg [ENTRY_W-1:0] free_rd_next;
    reg [ENTRY_W-1:0] free_wr_reg;
    reg [ENTRY_W-1:0] free_wr_next;
    reg [FREE_W-1:0] free_count_reg;
    reg [FREE_W-1:0] free_count_next;

    // Groups of eight IDs with a positive balance
    reg [PICK_GROUPS-1:0] ready_group_reg;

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
    reg [IDS-1:0] select_hot_reg;
    reg [IDS-1:0] select_hot_next;

    // Per-ID and per-entry state
    wire [IDS-1:0] write_open_any;
    wire [IDS-1:0] ready_any;
    wire [IDS-1:0] ready_any_next;
    wire [PICK_GROUPS-1:0] ready_group_next;
    wire [IDS-1:0] read_open;
    wire [ENTRY_W-1:0] read_tail[0:IDS-1];
    wire [READS-1:0] entry_offer;
    wire [READS-1:0] entry_last;
    wire [READS-1:0] entry_next;
    wire [ENTRY_W-1:0] entry_link[0:READS-1];

    wire queue_full;
    wire queue_empty;
    wire queue_single;
    wire [QUEUE_PTR_W-1:0] queue_rd_step;
    wire aw_add;
    wire w_last;
    wire w_done;

    wire [IDS-1:0] line_b_hot;
    wire [PICK_GROUPS-1:0] b_pick_group;
    wire [IDS-1:0] b_pick;
    wire [IDS-1:0] b_offer;
    wire b_take_go;
    wire resp_b_launch;
    reg [ID_W-1:0] b_pick_id;

    wire entry_free_any;
    wire entry_free_all;
    wire [ENTRY_W-1:0] alloc_entry;
    wire [READS-1:0] alloc_hot;
    wire ar_add;
    wire [ENTRY_W-1:0] ar_tail;
    wire ar_list_open;
    wire ar_list_empties;
    wire ar_new_head;

    wire r_pick_any;
    wire [ID_W-1:0] r_pick_id;
    wire [IDS-1:0] r_offer_hot;
    wire resp_r_launch;
    wire r_take;
    wire r_take_go;
    wire [READS-1:0] entry_final;
    wire r_take_final;
    wire r_offer_closes;
    wire r_offer_moves;
    reg [ENTRY_W-1:0] r_pop_entry;
    reg [ENTRY_W-1:0] r_next_entry;
    wire [READS-1:0] r_next_hot;
    wire r_pop;

    integer pick_index;
    integer head_index;
    integer free_index;
    integer entry_index;

    // Queue AW IDs in acceptance order
    assign queue_full = (queue_count_reg == QUEUE_FULL);
    assign queue_empty = (queue_count_reg == {COUNT_W{1'b0}});
    assign queue_single = (queue_count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
    assign aw_add = track & aw_accept & ~queue_full;
    assign w_last = track & w_last_accept;

    // Complete the oldest AW once a last W beat is available
    // W may run ahead of its AW. Completed bursts are counted until their AW arrives.
    assign w_done = ~queue_empty & ((w_ahead_reg != {COUNT_W{1'b0}}) | w_last);
    assign queue_rd_step = (queue_rd_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_rd_reg + 1'b1;

    always @* begin
        queue_wr_next = queue_wr_reg;
        queue_rd_next = queue_rd_reg;
        queue_count_next = queue_count_reg;
        w_ahead_next = w_ahead_reg;
        if (aw_add) begin
            queue_wr_next = (queue_wr_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_wr_reg + 1'b1;
        end
        if (w_done) begin
            queue_rd_next = queue_rd_step;
        end
        queue_count_next = queue_count_reg + {{(COUNT_W - 1) {1'b0}}, aw_add}
            - {{(COUNT_W - 1) {1'b0}}, w_done};
        w_ahead_next = w_ahead_reg + {{(COUNT_W - 1) {1'b0}}, w_last}
            - {{(COUNT_W - 1) {1'b0}}, w_done};
    end

    // Keep the oldest queued ID as a one-hot word
    // A new AW becomes the oldest when the queue is empty after this cycle's completion.
    always @* begin
        head_id = aw_id;
        if (w_done && !(queue_single && aw_add)) begin
            head_id = queue_id_mem[queue_rd_step];
        end
        head_hot_next = head_hot_reg;
        if (w_done || (queue_empty && aw_add)) begin
            for (head_index = 0; head_index < IDS; head_index = head_index + 1) begin
                head_hot_next[head_index] = (head_id == head_index[ID_W-1:0]);
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n || !track) begin
            queue_wr_reg <= {QUEUE_PTR_W{1'b0}};
            queue_rd_reg <= {QUEUE_PTR_W{1'b0}};
            queue_count_reg <= {COUNT_W{1'b0}};
            w_ahead_reg <= {COUNT_W{1'b0}};
            head_hot_reg <= {IDS{1'b0}};
        end else begin
            queue_wr_reg <= queue_wr_next;
            queue_rd_reg <= queue_rd_next;
            queue_count_reg <= queue_count_next;
            w_ahead_reg <= w_ahead_next;
            head_hot_reg <= head_hot_next;
        end
    end

    always @(posedge clk) begin
        if (aw_add) begin
            queue_id_mem[queue_wr_reg] <= aw_id;
        end
    end

    // Pick the lowest ID with a positive balance
    // A register per group of eight IDs keeps the pick to two short priority chains from
    // flops, and the take and the completion of this cycle only update the balances.
    genvar group;
    genvar member;
    generate
        for (group = 0; group < PICK_GROUPS; group = group + 1) begin : g_group
            wire [PICK_GROUP-1:0] members;

            assign members = ready_any[group*PICK_GROUP+:PICK_GROUP];
            assign ready_group_next[group] = |ready_any_next[group*PICK_GROUP+:PICK_GROUP];

            if (group == 0) begin : g_first
                assign b_pick_group[group] = ready_group_reg[group];
            end else begin : g_later
                assign b_pick_group[group] = ready_group_reg[group] & ~|ready_group_reg[group-1:0];
            end

            assign b_pick[group*PICK_GROUP] = b_pick_group[group] & members[0];
            for (member = 1; member < PICK_GROUP; member = member + 1) begin : g_member
                assign b_pick[group*PICK_GROUP+member] = b_pick_group[group] & members[member]
                    & ~|members[member-1:0];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n || !track) begin
            ready_group_reg <= {PICK_GROUPS{1'b0}};
        end else begin
            ready_group_reg <= ready_group_next;
        end
    end

    always @* begin
        b_pick_id = {ID_W{1'b0}};
        for (pick_index = 0; pick_index < IDS; pick_index = pick_index + 1) begin
            b_pick_id = b_pick_id | ({ID_W{b_pick[pick_index]}} & pick_index[ID_W-1:0]);
        end
    end

    // Offer a B for one ID
    // In the cut the offer is the pick, else the delay line's B. The take itself depends on
    // BREADY at the port, so it only enables the balance updates.
    assign line_b_hot = {{(IDS - 1) {1'b0}}, 1'b1} << line_b_id;
    assign b_offer = cut ? b_pick : line_b_hot;
    assign resp_b_launch = track & cut & (|ready_group_reg) & (~resp_bvalid_reg | resp_bready);
    assign b_take_go = track & (cut ? resp_b_launch : line_b_accept);

    // Hand out free read entries in order
    // Which entry a read gets is never seen outside, so a queue of free entries replaces a
    // search for the lowest one.
    assign entry_free_any = (free_count_reg != {FREE_W{1'b0}});
    assign entry_free_all = (free_count_reg == FREE_ALL);
    assign alloc_entry = free_mem[free_rd_reg];
    assign alloc_hot = {{(READS - 1) {1'b0}}, 1'b1} << alloc_entry;
    assign ar_add = track & ar_accept & entry_free_any;

    always @* begin
        free_rd_next = free_rd_reg;
        free_wr_next = free_wr_reg;
        if (ar_add) begin
            free_rd_next = (free_rd_reg == FREE_LAST) ? {ENTRY_W{1'b0}} : free_rd_reg + 1'b1;
        end
        if (r_pop) begin
            free_wr_next = (free_wr_reg == FREE_LAST) ? {ENTRY_W{1'b0}} : free_wr_reg + 1'b1;
        end
        free_count_next = free_count_reg;
        if (ar_add && !r_pop) begin
            free_count_next = free_count_reg - 1'b1;
        end else if (r_pop && !ar_add) begin
            free_count_next = free_count_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || !track) begin
            free_rd_reg <= {ENTRY_W{1'b0}};
            free_wr_reg <= {ENTRY_W{1'b0}};
            free_count_reg <= FREE_ALL;
        end else begin
            free_rd_reg <= free_rd_next;
            free_wr_reg <= free_wr_next;
            free_count_reg <= free_count_next;
        end
    end

    // Write the offered entry behind the free ones in every cycle
    // The slot is taken only when the entry pops, so the late take stays off the write
    // enable. With every entry free the slot is the oldest free one and is left alone.
    always @(posedge clk) begin
        if (!rst_n || !track) begin
            for (free_index = 0; free_index < READS; free_index = free_index + 1) begin
                free_mem[free_index] <= free_index[ENTRY_W-1:0];
            end
        end else if (!entry_free_all) begin
            free_mem[free_wr_reg] <= r_pop_entry;
        end
    end

    // Append a read to the list of its ID
    // The new entry is the head when its list is closed or closes in this cycle.
    assign ar_tail = read_tail[ar_id];
    assign ar_list_open = read_open[ar_id];
    assign ar_list_empties = r_take_go & r_offer_closes & r_offer_hot[ar_id];
    assign ar_new_head = ~ar_list_open | ar_list_empties;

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
    assign r_take_go = track & r_take;

    // Offer an R beat for one ID
    // Every head entry compares its own ID with both offers, so the burst is found from
    // registers, the cut selects late, and the take (which depends on RREADY at the port)
    // only enables the updates.
    assign r_offer_hot = cut ? select_hot_reg : ({{(IDS - 1) {1'b0}}, 1'b1} << line_r_id);

    // Count the beat against that burst
    // Beats from the delay line end a burst at RLAST alone, as the checker ends it. A diverged
    // checker that missed a beat takes the next burst's beats as the rest of the old one, and
    // a count would close the old burst early and lose the new one.
    assign entry_final = entry_offer & (cut ? entry_last : {READS{line_r_last}});
    assign r_take_final = |entry_final;
    assign r_offer_closes = |(entry_final & ~entry_next);
    assign r_offer_moves = |(entry_final & entry_next);
    assign r_pop = r_take_go & r_take_final;

    always @* begin
        r_pop_entry  = {ENTRY_W{1'b0}};
        r_next_entry = {ENTRY_W{1'b0}};
        for (entry_index = 0; entry_index < READS; entry_index = entry_index + 1) begin
            r_pop_entry = r_pop_entry
                | ({ENTRY_W{entry_offer[entry_index]}} & entry_index[ENTRY_W-1:0]);
            r_next_entry = r_next_entry
                | ({ENTRY_W{entry_offer[entry_index]}} & entry_link[entry_index]);
        end
    end

    assign r_next_hot = {{(READS - 1) {1'b0}}, 1'b1} << r_next_entry;

    // Per-ID write balance and read list
    genvar id;
    generate
        for (id = 0; id < IDS; id = id + 1) begin : g_id
            localparam [ID_W-1:0] ID_VALUE = id;

            reg [COUNT_W-1:0] open_reg;
            reg [BALANCE_W-1:0] ready_reg;
            reg ready_any_reg;
            reg list_open_reg;
            reg [ENTRY_W-1:0] tail_reg;

            wire add_here;
            wire done_here;
            wire take_here;
            wire [COUNT_W-1:0] open_up;
            wire [COUNT_W-1:0] open_down;
            wire [COUNT_W-1:0] open_next;
            wire [BALANCE_W-1:0] ready_up;
            wire [BALANCE_W-1:0] ready_down;
            wire [BALANCE_W-1:0] ready_next;
            wire ready_any_up;
            wire ready_any_down;
            wire append_here;
            wire empties;
            wire list_open_next;
            wire [ENTRY_W-1:0] tail_next;

            // Count AWs without B, and AWs whose W is complete less Bs given
            // The balance goes negative when the delay line answers before the checker's last
            // W beat, which keeps a second B from being made for that AW.
            assign add_here = aw_add & (aw_id == ID_VALUE);
            assign done_here = w_done & head_hot_reg[id];

            // Take a B only for a write the checker has open
            assign take_here = b_take_go & b_offer[id] & write_open_any[id];

            // Step both counts with the take as a late select
            assign open_up = open_reg + 1'b1;
            assign open_down = open_reg - 1'b1;
            assign open_next = (add_here == take_here) ? open_reg : add_here ? open_up : open_down;
            assign ready_up = ready_reg + 1'b1;
            assign ready_down = ready_reg - 1'b1;
            assign ready_next = (done_here == take_here) ? ready_reg
                : done_here ? ready_up : ready_down;

            // Keep a positive balance as a flag, for each outcome of this cycle
            assign ready_any_up = ~ready_up[BALANCE_W-1] & (ready_up != {BALANCE_W{1'b0}});
            assign ready_any_down = ~ready_down[BALANCE_W-1] & (ready_down != {BALANCE_W{1'b0}});
            assign ready_any[id] = ready_any_reg;
            assign ready_any_next[id] = take_here ? (done_here ? ready_any_reg : ready_any_down)
                : (done_here ? ready_any_up : ready_any_reg);

            // Link reads of one ID in order
            assign append_here = ar_add & (ar_id == ID_VALUE);
            assign empties = r_take_go & r_offer_closes & r_offer_hot[id];
            assign list_open_next = append_here | (list_open_reg & ~empties);
            assign tail_next = append_here ? alloc_entry : tail_reg;

            always @(posedge clk) begin
                if (!rst_n || !track) begin
                    open_reg <= {COUNT_W{1'b0}};
                    ready_reg <= {BALANCE_W{1'b0}};
                    ready_any_reg <= 1'b0;
                    list_open_reg <= 1'b0;
                    tail_reg <= {ENTRY_W{1'b0}};
                end else begin
                    open_reg <= open_next;
                    ready_reg <= ready_next;
                    ready_any_reg <= ready_any_next[id];
                    list_open_reg <= list_open_next;
                    tail_reg <= tail_next;
                end
            end

            assign write_open_any[id] = (open_reg != {COUNT_W{1'b0}});
            assign read_open[id] = list_open_reg;
            assign read_tail[id] = tail_reg;
        end
    endgenerate

    // Read table entries
    // Each entry holds one burst: its ID, the beats still owed after the current one, and
    // the next entry of the same ID. Only the oldest burst of an ID is its head.
    genvar entry;
    generate
        for (entry = 0; entry < READS; entry = entry + 1) begin : g_entry
            localparam [ENTRY_W-1:0] ENTRY_VALUE = entry;

            reg head_reg;
            reg next_reg;
            reg [ID_W-1:0] owner_reg;
            reg [LEN_W-1:0] len_reg;
            reg last_reg;
            reg [ENTRY_W-1:0] link_reg;

            wire alloc_here;
            wire take_here;
            wire link_here;
            wire promote_here;

            assign alloc_here = ar_add & alloc_hot[entry];
            assign take_here = r_take_go & entry_offer[entry];
            assign link_here = ar_add & ar_list_open & (ar_tail == ENTRY_VALUE);
            assign promote_here = r_take_go & r_offer_moves & r_next_hot[entry];

            // Match the offered ID at the head
            assign entry_offer[entry] = head_reg
                & (cut ? (owner_reg == select_id_reg) : (owner_reg == line_r_id));

            always @(posedge clk) begin
                if (!rst_n || !track) begin
                    head_reg <= 1'b0;
                    next_reg <= 1'b0;
                end else begin
                    if (alloc_here) begin
                        head_reg <= ar_new_head;
                    end else if (take_here && entry_final[entry]) begin
                        head_reg <= 1'b0;
                    end else if (promote_here) begin
                        head_reg <= 1'b1;
                    end
                    if (alloc_here) begin
                        next_reg <= 1'b0;
                    end else if (link_here) begin
                        next_reg <= 1'b1;
                    end
                end
            end

            // Store the burst and its successor
            always @(posedge clk) begin
                if (alloc_here) begin
                    owner_reg <= ar_id;
                    len_reg   <= ar_len;
                    last_reg  <= (ar_len == {LEN_W{1'b0}});
                end else if (take_here && !entry_final[entry] && !last_reg) begin
                    len_reg  <= len_reg - 1'b1;
                    last_reg <= (len_reg == {{(LEN_W - 1) {1'b0}}, 1'b1});
                end
                if (link_here) begin
                    link_reg <= alloc_entry;
                end
            end

            assign entry_last[entry] = last_reg;
            assign entry_next[entry] = next_reg;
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
        select_hot_next = select_hot_reg;
        if (resp_r_launch && r_take_final) begin
            select_valid_next = 1'b0;
        end else if (!select_valid_reg && r_pick_any) begin
            select_valid_next = 1'b1;
            select_id_next = r_pick_id;
            select_hot_next = {{(IDS - 1) {1'b0}}, 1'b1} << r_pick_id;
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
            select_hot_reg <= {IDS{1'b0}};
        end else begin
            resp_bvalid_reg <= resp_bvalid_next;
            resp_bid_reg <= resp_bid_next;
            resp_rvalid_reg <= resp_rvalid_next;
            resp_rid_reg <= resp_rid_next;
            resp_rlast_reg <= resp_rlast_next;
            select_valid_reg <= select_valid_next;
            select_id_reg <= select_id_next;
            select_hot_reg <= select_hot_next;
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
