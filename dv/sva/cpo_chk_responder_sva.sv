// Checker responder assertions

`include "cpo_defs.vh"

module cpo_chk_responder_sva #(
    parameter ID_W   = `CPO_ID_W,
    parameter LEN_W  = `CPO_LEN_W,
    parameter READS  = 64,
    parameter WRITES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic track,
    input logic cut,
    input logic aw_accept,
    input logic [ID_W-1:0] aw_id,
    input logic w_last_accept,
    input logic ar_accept,
    input logic [ID_W-1:0] ar_id,
    input logic [LEN_W-1:0] ar_len,
    input logic line_b_accept,
    input logic [ID_W-1:0] line_b_id,
    input logic line_r_accept,
    input logic [ID_W-1:0] line_r_id,
    input logic line_r_last,
    input logic aw_room,
    input logic ar_room,
    input logic resp_bvalid,
    input logic [ID_W-1:0] resp_bid,
    input logic resp_bready,
    input logic resp_rvalid,
    input logic [ID_W-1:0] resp_rid,
    input logic resp_rlast,
    input logic resp_rready,
    input logic outstanding,
    input logic [$clog2(WRITES+1)-1:0] w_ahead,
    input logic [(1<<ID_W)-1:0] ready_any,
    input logic [(1<<ID_W)-1:0] b_pick,
    input logic [(((1<<ID_W) >= 8) ? (1<<ID_W) / 8 : 1)-1:0] ready_group,
    input logic [(1<<ID_W)-1:0] read_open,
    input logic select_valid,
    input logic [ID_W-1:0] select_id
);

    // Hold look-back checks off just after reset
    logic reset_recent;

    cpo_sva_reset_guard #(
        .LOOK_BACK(1)
    ) u_reset_guard (
        .clk(clk),
        .rst_n(rst_n),
        .reset_recent(reset_recent)
    );

    localparam int IDS = 1 << ID_W;
    localparam int PICK_GROUP = (IDS >= 8) ? 8 : IDS;
    localparam int PICK_GROUPS = IDS / PICK_GROUP;

    // Reference view of the checker's open requests
    int accepted_writes[IDS];
    int completed_writes[IDS];
    int answered_writes[IDS];
    int waiting_w[$];
    int early_w_bursts;
    int read_lengths[IDS][$];
    int read_beats[IDS];

    logic b_answer_ok;
    logic r_answer_ok;
    logic r_last_ok;
    logic resp_b_fire;
    logic resp_r_fire;
    logic line_b_fire;
    logic line_r_fire;

    assign resp_b_fire = track && cut && resp_bvalid && resp_bready;
    assign resp_r_fire = track && cut && resp_rvalid && resp_rready;
    assign line_b_fire = track && !cut && line_b_accept;
    assign line_r_fire = track && !cut && line_r_accept;

    // Follow requests and responses at the checker's port
    always_ff @(posedge clk) begin
        if (!rst_n || !track) begin
            for (int id = 0; id < IDS; id++) begin
                accepted_writes[id]  <= 0;
                completed_writes[id] <= 0;
                answered_writes[id]  <= 0;
                read_lengths[id].delete();
                read_beats[id] <= 0;
            end
            waiting_w.delete();
            early_w_bursts <= 0;
        end else begin
            if (w_last_accept) begin
                if (waiting_w.size() > 0) begin
                    completed_writes[waiting_w[0]] <= completed_writes[waiting_w[0]] + 1;
                    void'(waiting_w.pop_front());
                end else begin
                    early_w_bursts <= early_w_bursts + 1;
                end
            end else if (early_w_bursts > 0 && waiting_w.size() > 0) begin
                completed_writes[waiting_w[0]] <= completed_writes[waiting_w[0]] + 1;
                void'(waiting_w.pop_front());
                early_w_bursts <= early_w_bursts - 1;
            end
            if (resp_b_fire) begin
                answered_writes[resp_bid] <= answered_writes[resp_bid] + 1;
            end else if (line_b_fire && accepted_writes[line_b_id] > answered_writes[line_b_id]) begin
                answered_writes[line_b_id] <= answered_writes[line_b_id] + 1;
            end
            if (aw_accept && aw_room) begin
                accepted_writes[aw_id] <= accepted_writes[aw_id] + 1;
                waiting_w.push_back(int'(aw_id));
            end
            if (resp_r_fire && read_lengths[resp_rid].size() > 0) begin
                if (read_beats[resp_rid] == read_lengths[resp_rid][0]) begin
                    void'(read_lengths[resp_rid].pop_front());
                    read_beats[resp_rid] <= 0;
                end else begin
                    read_beats[resp_rid] <= read_beats[resp_rid] + 1;
                end
            end else if (line_r_fire && read_lengths[line_r_id].size() > 0) begin
                // Beats from the delay line end a burst at RLAST alone, as the checker ends it
                if (line_r_last) begin
                    void'(read_lengths[line_r_id].pop_front());
                    read_beats[line_r_id] <= 0;
                end else if (read_beats[line_r_id] < read_lengths[line_r_id][0]) begin
                    read_beats[line_r_id] <= read_beats[line_r_id] + 1;
                end
            end
            if (ar_accept && ar_room) begin
                read_lengths[ar_id].push_back(int'(ar_len));
            end
        end
    end

    // Compare each answer with the reference view
    always_comb begin
        b_answer_ok = completed_writes[resp_bid] > answered_writes[resp_bid];
        r_answer_ok = read_lengths[resp_rid].size() > 0;
        r_last_ok   = 1'b1;
        if (r_answer_ok) begin
            r_last_ok = resp_rlast == (read_beats[resp_rid] == read_lengths[resp_rid][0]);
        end
    end

    // Answer only what is open
    a_b_answers_open_write :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        resp_b_fire |-> b_answer_ok);

    a_r_answers_open_read :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        resp_r_fire |-> r_answer_ok);

    a_r_last_on_length :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) resp_r_fire |-> r_last_ok);

    // Hold responses until taken
    a_b_stable :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent) || !cut || !track)
        resp_bvalid && !resp_bready |=> resp_bvalid && $stable(
        resp_bid
    ));

    a_r_stable :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent) || !cut || !track)
        resp_rvalid && !resp_rready |=> resp_rvalid && $stable(
        {resp_rid, resp_rlast}
    ));

    a_quiet_without_cut :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !cut || !track |=> !resp_bvalid && !resp_rvalid);

    // Check the core's request limits
    a_write_limit :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        track && aw_accept |-> aw_room);

    a_read_limit :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        track && ar_accept |-> ar_room);

    a_w_ahead_limit :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) w_ahead < WRITES);

    // Check the pick, its group flags and the R offer against the state they stand for
    a_pick_lowest :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        b_pick == (ready_any & (~ready_any + 1'b1)));

    generate
        for (genvar group = 0; group < PICK_GROUPS; group++) begin : g_group
            a_group_flag :
            assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                ready_group[group] == |ready_any[group*PICK_GROUP+:PICK_GROUP]);
        end
    endgenerate

    a_select_open :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        select_valid |-> read_open[select_id]);

    // Leave the cut with nothing open
    a_cut_ends_idle :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent)) track && $fell(
        cut
    ) |-> !$past(
        outstanding
    ));

    a_cleared_when_idle :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !track |=> !outstanding);

endmodule

bind cpo_chk_responder cpo_chk_responder_sva #(
    .ID_W  (ID_W),
    .LEN_W (LEN_W),
    .READS (READS),
    .WRITES(WRITES)
) u_cpo_chk_responder_sva (
    .clk(clk),
    .rst_n(rst_n),
    .track(track),
    .cut(cut),
    .aw_accept(aw_accept),
    .aw_id(aw_id),
    .w_last_accept(w_last_accept),
    .ar_accept(ar_accept),
    .ar_id(ar_id),
    .ar_len(ar_len),
    .line_b_accept(line_b_accept),
    .line_b_id(line_b_id),
    .line_r_accept(line_r_accept),
    .line_r_id(line_r_id),
    .line_r_last(line_r_last),
    .aw_room(aw_room),
    .ar_room(ar_room),
    .resp_bvalid(resp_bvalid),
    .resp_bid(resp_bid),
    .resp_bready(resp_bready),
    .resp_rvalid(resp_rvalid),
    .resp_rid(resp_rid),
    .resp_rlast(resp_rlast),
    .resp_rready(resp_rready),
    .outstanding(outstanding),
    .w_ahead(w_ahead_reg),
    .ready_any(ready_any),
    .b_pick(b_pick),
    .ready_group(ready_group_reg),
    .read_open(read_open),
    .select_valid(select_valid_reg),
    .select_id(select_id_reg)
);
