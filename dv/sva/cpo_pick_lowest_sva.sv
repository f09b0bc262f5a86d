// Lowest-flag picker assertions

module cpo_pick_lowest_sva #(
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] flags,
    input logic any,
    input logic [$clog2(WIDTH)-1:0] index
);

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    logic flags_known;
    logic [WIDTH-1:0] below;

    assign flags_known = !$isunknown(flags);
    assign below = (WIDTH'(1) << index) - WIDTH'(1);

    // Check the pick at the clock edge
    // The picker is combinational, so its outputs are checked where they are used, at the edge of
    // the parent's clock. Unknown flags (an empty FIFO slot in the parent) have no defined pick.
    a_known :
    assert property (flags_known |-> !$isunknown({any, index}));

    a_any :
    assert property (flags_known |-> any == |flags);

    a_pick_set :
    assert property (flags_known && any |-> flags[index]);

    a_pick_lowest :
    assert property (flags_known && any |-> (flags & below) == '0);

    c_pick_above_zero :
    cover property (flags_known && any && (index != '0));

endmodule

// Bind through the parents, because the picker has no clock of its own
bind cpo_gate_fwd cpo_pick_lowest_sva #(
    .WIDTH(LINES)
) u_upper_pick_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flags(u_upper.flags),
    .any  (u_upper.any),
    .index(u_upper.index)
);

bind cpo_gate_fwd cpo_pick_lowest_sva #(
    .WIDTH(LINES)
) u_lower_pick_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flags(u_lower.flags),
    .any  (u_lower.any),
    .index(u_lower.index)
);

bind cpo_chk_responder cpo_pick_lowest_sva #(
    .WIDTH(IDS)
) u_read_pick_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flags(u_pick_read.flags),
    .any  (u_pick_read.any),
    .index(u_pick_read.index)
);
