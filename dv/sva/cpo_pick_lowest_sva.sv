// Lowest-flag picker assertions

module cpo_pick_lowest_sva #(
    parameter WIDTH = 64
) (
    input logic [WIDTH-1:0] flags,
    input logic any,
    input logic [$clog2(WIDTH)-1:0] index
);

    logic [WIDTH-1:0] below;

    assign below = (WIDTH'(1) << index) - WIDTH'(1);

    // Check the pick after inputs settle
    always_comb begin
        a_any : assert final (any == |flags);
        a_pick_set : assert final (!any || flags[index]);
        a_pick_lowest : assert final (!any || (flags & below) == '0);
    end

endmodule

bind cpo_pick_lowest cpo_pick_lowest_sva #(
    .WIDTH(WIDTH)
) u_cpo_pick_lowest_sva (
    .flags(flags),
    .any  (any),
    .index(index)
);
