// BIST test port checks

`include "cpo_bist_defs.vh"

module cpo_bist_port_sva (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_BIST_CORE_W-1:0] act_core,
    input logic test_mode_next,
    input logic strobe,
    input logic test_start,
    input logic [`CPO_BIST_CHAINS-1:0] stim,
    input logic [`CPO_BIST_CHAINS-1:0] scan_out,
    input logic [`CPO_BIST_CORES-1:0] core_test_mode,
    input logic [`CPO_BIST_CORES-1:0] core_scan_en,
    input logic [`CPO_BIST_CORES-1:0] core_clk_en,
    input logic [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_in,
    input logic [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_out,
    input logic [`CPO_BIST_CORES-1:0] core_reset
);

    localparam int CHAINS = `CPO_BIST_CHAINS;

    default clocking cb @(posedge clk);
    endclocking

    // Hold look-back checks off just after reset
    logic reset_recent;

    cpo_sva_reset_guard #(
        .LOOK_BACK(1)
    ) u_reset_guard (
        .clk(clk),
        .rst_n(rst_n),
        .reset_recent(reset_recent)
    );

    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    logic [CHAINS-1:0] selected_out;

    // Keep the last cycle's values in flops of the checker. Verilator mixes up $past of a net
    // declared inside a generate loop between the loop's copies, so no property uses it there.
    logic strobe_q;
    logic test_start_q;
    logic [`CPO_BIST_CORE_W-1:0] act_core_q;
    logic [`CPO_BIST_CORES-1:0] shift_q;
    logic [CHAINS-1:0] stim_q;
    logic [CHAINS-1:0] selected_out_q;
    logic [CHAINS-1:0] scan_out_q;
    logic [`CPO_BIST_CORES*CHAINS-1:0] scan_in_q;

    assign selected_out = core_scan_out[int'(act_core)*CHAINS+:CHAINS];

    always @(posedge clk) begin
        strobe_q <= strobe;
        test_start_q <= test_start;
        act_core_q <= act_core;
        stim_q <= stim;
        selected_out_q <= selected_out;
        scan_out_q <= scan_out;
        scan_in_q <= core_scan_in;
        for (int core = 0; core < `CPO_BIST_CORES; core++) begin
            shift_q[core] <= strobe && test_mode_next && (int'(act_core) == core) && !test_start;
        end
    end

    // Check the strobe against the port of the core under test
    a_strobe_is_shift :
    assert property (
        strobe == (core_test_mode[act_core] && core_scan_en[act_core] && core_clk_en[act_core]));

    // Check the scan-out entry register moves only at a strobe
    a_scan_out_moves_at_strobe :
    assert property (disable iff ($sampled(reset_recent)) (scan_out != scan_out_q) |-> strobe_q || test_start_q);

    a_scan_out_takes_selected :
    assert property (disable iff ($sampled(reset_recent)) strobe_q && !test_start_q |-> scan_out == selected_out_q);

    a_scan_out_start_clear :
    assert property (disable iff ($sampled(reset_recent)) test_start_q |-> scan_out == '0);

    for (genvar core = 0; core < `CPO_BIST_CORES; core++) begin : g_core
        logic functional;
        logic [CHAINS-1:0] scan_in;

        assign scan_in = core_scan_in[core*CHAINS+:CHAINS];
        assign functional = !core_test_mode[core] && !core_scan_en[core] && core_clk_en[core] &&
            (scan_in == '0) && !core_reset[core];

        // Check the functional values in and right after reset
        a_reset_functional :
        assert property (disable iff (1'b0) !rst_n |=> functional);

        // Check a core not under test is never disturbed
        a_others_functional :
        assert property (disable iff ($sampled(reset_recent)) (int'(act_core_q) != core) |-> functional);

        a_clk_gated_only_in_test :
        assert property (!core_clk_en[core] |-> core_test_mode[core]);

        a_scan_en_only_in_test :
        assert property (core_scan_en[core] |-> core_test_mode[core]);

        a_scan_in_zero_outside_test :
        assert property (!core_test_mode[core] |-> scan_in == '0);

        a_reset_clock_running :
        assert property (core_reset[core] |-> core_clk_en[core] && !core_test_mode[core]);

        // Check the scan-in register moves only at a strobe
        a_scan_in_moves_at_strobe :
        assert property (disable iff ($sampled(reset_recent)) $past(
            rst_n
        ) && (scan_in != scan_in_q[core*CHAINS+:CHAINS]) |-> strobe_q || !core_test_mode[core]);

        c_core_shifts :
        cover property (strobe && (int'(act_core) == core));

        a_scan_in_takes_stim :
        assert property (disable iff ($sampled(reset_recent)) shift_q[core] |-> scan_in == stim_q);
    end

endmodule

bind cpo_bist_port cpo_bist_port_sva u_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .act_core(act_core),
    .test_mode_next(test_mode_next),
    .strobe(strobe),
    .test_start(test_start),
    .stim(stim),
    .scan_out(scan_out),
    .core_test_mode(core_test_mode),
    .core_scan_en(core_scan_en),
    .core_clk_en(core_clk_en),
    .core_scan_in(core_scan_in),
    .core_scan_out(core_scan_out),
    .core_reset(core_reset)
);
