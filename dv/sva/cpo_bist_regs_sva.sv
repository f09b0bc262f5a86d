// BIST register file checks

`include "cpo_bist_defs.vh"

module cpo_bist_regs_sva (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic cmd_start,
    input logic cmd_abort,
    input logic test_done,
    input logic busy_reg,
    input logic [`CPO_BIST_CORE_W-1:0] act_core,
    input logic [`CPO_BIST_MODE_W-1:0] act_mode,
    input logic act_chain_first,
    input logic [`CPO_BIST_PULSES_W-1:0] act_pulses,
    input logic [`CPO_BIST_SETTLE_W-1:0] act_settle,
    input logic [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    input logic [`CPO_BIST_INIT_W-1:0] act_init,
    input logic [`CPO_BIST_LENGTH_W-1:0] act_length,
    input logic [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    input logic [`CPO_BIST_STATE_W-1:0] act_seed,
    input logic [`CPO_BIST_CHAINS-1:0] act_mask,
    input logic [`CPO_BIST_ADDR_W-5:0] act_base,
    input logic [`CPO_BIST_STATE_W-1:0] act_expect,
    input logic [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_offline,
    input logic [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch,
    input logic irq_o,
    input logic [1:0] fault_o
);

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

    logic access;
    logic start_write;
    logic was_reset_reg;
    logic [`CPO_BIST_CORE_W+`CPO_BIST_MODE_W+1+`CPO_BIST_PULSES_W+`CPO_BIST_SETTLE_W+
           `CPO_BIST_DIVIDER_W+`CPO_BIST_INIT_W+`CPO_BIST_LENGTH_W+`CPO_BIST_PATTERNS_W+
           3*`CPO_BIST_STATE_W+`CPO_BIST_ADDR_W-4+2*`CPO_BIST_TMO_LOG_W-1:0] active;

    assign access = s_apb_psel && s_apb_penable && s_apb_pready;
    assign start_write = access && s_apb_pwrite && (s_apb_paddr == `CPO_BIST_REG_CTRL) &&
        s_apb_pwdata[0];
    assign active = {
        act_core,
        act_mode,
        act_chain_first,
        act_pulses,
        act_settle,
        act_divider,
        act_init,
        act_length,
        act_patterns,
        act_seed,
        act_mask,
        act_base,
        act_expect,
        act_tmo_offline,
        act_tmo_fetch
    };

    // Track the reset
    always @(posedge clk) begin
        was_reset_reg <= !rst_n;
    end

    // Check the port opens one cycle after reset
    a_not_ready_in_reset :
    assert property (disable iff (1'b0) was_reset_reg |-> !s_apb_pready);

    a_ready_after_reset :
    assert property (!was_reset_reg |-> s_apb_pready);

    a_error_in_access :
    assert property (s_apb_pslverr |-> s_apb_psel && s_apb_penable);

    // Check the fault rails and the interrupt
    a_rails_valid :
    assert property (fault_o inside {`CPO_BIST_FAULT_OK, `CPO_BIST_FAULT_RAISED});

    a_rails_reset :
    assert property (disable iff (1'b0) was_reset_reg |-> fault_o == `CPO_BIST_FAULT_OK && !irq_o);

    // verilog_format: off
    a_rails_rise_at_end :
    assert property (disable iff ($sampled(reset_recent)) fault_o == `CPO_BIST_FAULT_OK |=>
        fault_o == `CPO_BIST_FAULT_OK || $past(test_done));
    // verilog_format: on

    a_irq_rises_at_end :
    assert property (disable iff ($sampled(reset_recent)) !irq_o |=> !irq_o || $past(test_done));

    // Check starts and aborts
    // verilog_format: off
    a_refused_start_keeps :
    assert property (disable iff ($sampled(reset_recent)) start_write && s_apb_pslverr && !test_done |=>
        !cmd_start && $stable(active) && $stable(busy_reg));
    // verilog_format: on

    a_active_moves_at_start :
    assert property (disable iff ($sampled(reset_recent)) !$stable(active) |-> cmd_start);

    a_start_after_idle :
    assert property (disable iff ($sampled(reset_recent)) cmd_start |-> busy_reg && !$past(busy_reg));

    a_start_pulse :
    assert property (cmd_start |=> !cmd_start);

    a_start_seeded :
    assert property (cmd_start |-> (act_mode != `CPO_BIST_MODE_PRPG) || (act_seed != '0));

    a_abort_while_busy :
    assert property (disable iff ($sampled(reset_recent)) cmd_abort |-> $past(busy_reg && !test_done));

    a_busy_falls_at_end :
    assert property (busy_reg && !test_done |=> busy_reg);

    // Check the active settings stay in range
    a_mode_range :
    assert property (act_mode != 2'd3);

    a_pulses_range :
    assert property (act_pulses inside {[1 : 2]});

    a_settle_range :
    assert property (act_settle >= `CPO_BIST_SETTLE_MIN);

    a_divider_range :
    assert property (act_divider inside {[1 : `CPO_BIST_DIVIDER_MAX]});

    a_length_range :
    assert property (act_length inside {[`CPO_BIST_LENGTH_MIN : `CPO_BIST_LENGTH_MAX]});

    a_patterns_range :
    assert property (act_patterns inside {[1 : `CPO_BIST_PATTERNS_MAX]});

    a_timeout_range :
    assert property (
        act_tmo_offline inside {[`CPO_BIST_TMO_LOG_MIN : `CPO_BIST_TMO_LOG_MAX]} &&
        act_tmo_fetch inside {[`CPO_BIST_TMO_LOG_MIN : `CPO_BIST_TMO_LOG_MAX]});

endmodule

bind cpo_bist_regs cpo_bist_regs_sva u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .cmd_start(cmd_start),
    .cmd_abort(cmd_abort),
    .test_done(test_done),
    .busy_reg(busy_reg),
    .act_core(act_core),
    .act_mode(act_mode),
    .act_chain_first(act_chain_first),
    .act_pulses(act_pulses),
    .act_settle(act_settle),
    .act_divider(act_divider),
    .act_init(act_init),
    .act_length(act_length),
    .act_patterns(act_patterns),
    .act_seed(act_seed),
    .act_mask(act_mask),
    .act_base(act_base),
    .act_expect(act_expect),
    .act_tmo_offline(act_tmo_offline),
    .act_tmo_fetch(act_tmo_fetch),
    .irq_o(irq_o),
    .fault_o(fault_o)
);
