// Gate write intake checks

`include "cpo_defs.vh"

module cpo_gate_intake_sva #(
    parameter int LINES = `CPO_LINES
) (
    input logic clk,
    input logic rst_n,
    input logic beat_go,
    input logic store,
    input logic merge,
    input logic alloc,
    input logic full,
    input logic commit_now,
    input logic first_beat_reg,
    input logic youngest_valid_reg,
    input logic [$clog2(LINES)-1:0] youngest_index_reg,
    input logic [$clog2(LINES)-1:0] tail_index,
    input logic i2_valid_reg,
    input logic i2_last_reg,
    input logic [3:0] b_level,
    input logic b_valid,
    input logic b_ready,
    input logic aw_valid,
    input logic aw_ready,
    input logic [`CPO_ADDR_W-1:0] aw_addr,
    input logic [`CPO_PROT_W-1:0] aw_prot,
    input logic [`CPO_CACHE_W-1:0] aw_cache,
    input logic aw_device,
    input logic aw_same_line,
    input logic w_valid,
    input logic w_ready,
    input logic w_last
);

    localparam int B_DEPTH = 8;
    localparam int KEY_W = `CPO_TAG_W + `CPO_PROT_W + `CPO_CACHE_W;

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    // Check merges go only into the youngest line
    a_youngest_is_last :
    assert property (youngest_valid_reg |-> youngest_index_reg == tail_index - 1'b1);

    a_merge_youngest :
    assert property (beat_go && store && merge |-> youngest_valid_reg);

    a_alloc_has_room :
    assert property (alloc |-> !full);

    // Check a burst stays in the line its first beat chose
    a_burst_one_line :
    assert property (beat_go && store && !first_beat_reg && !commit_now |-> merge);

    // Check every burst gets one response slot
    a_b_credit :
    assert property (i2_valid_reg && i2_last_reg |-> 32'(b_level) < B_DEPTH);

    a_aw_with_last :
    assert property (aw_valid && aw_ready |-> w_valid && w_ready && w_last);

    a_b_held :
    assert property (b_valid && !b_ready |=> b_valid);

    // Keep the youngest line's address and attributes apart from the RTL
    logic [KEY_W-1:0] aw_key;
    logic [KEY_W-1:0] youngest_key;

    assign aw_key = {aw_addr[`CPO_ADDR_W-1:6], aw_prot, aw_cache};

    always @(posedge clk) begin
        if (alloc) begin
            youngest_key <= aw_key;
        end
    end

    // Check the flags that come with the burst
    a_same_line_flag :
    assert property (aw_valid && first_beat_reg && youngest_valid_reg |->
        aw_same_line == (aw_key == youngest_key));

    a_device_flag :
    assert property (aw_valid |-> aw_device == !aw_cache[`CPO_CACHE_MODIFIABLE]);

    // Check a later beat that is stored has the youngest line's address and attributes
    a_later_beat_line :
    assert property (beat_go && store && !first_beat_reg && youngest_valid_reg |->
        aw_key == youngest_key);

    c_merge :
    cover property (beat_go && merge);
    c_full_stall :
    cover property (aw_valid && w_valid && full && !beat_go);

endmodule

bind cpo_gate_intake cpo_gate_intake_sva #(
    .LINES(LINES)
) u_gate_intake_sva (
    .clk(clk),
    .rst_n(rst_n),
    .beat_go(beat_go),
    .store(store),
    .merge(merge),
    .alloc(alloc),
    .full(full),
    .commit_now(commit_now),
    .first_beat_reg(first_beat_reg),
    .youngest_valid_reg(youngest_valid_reg),
    .youngest_index_reg(youngest_index_reg),
    .tail_index(tail_index),
    .i2_valid_reg(i2_valid_reg),
    .i2_last_reg(i2_last_reg),
    .b_level(b_level),
    .b_valid(b_valid),
    .b_ready(b_ready),
    .aw_valid(aw_valid),
    .aw_ready(aw_ready),
    .aw_addr(aw_addr),
    .aw_prot(aw_prot),
    .aw_cache(aw_cache),
    .aw_device(aw_device),
    .aw_same_line(aw_same_line),
    .w_valid(w_valid),
    .w_ready(w_ready),
    .w_last(w_last)
);
