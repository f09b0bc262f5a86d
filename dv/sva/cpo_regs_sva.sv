// Register file checks

`include "cpo_defs.vh"

module cpo_regs_sva (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`CPO_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`CPO_APB_DATA_W-1:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic [2*`CPO_SKEW_W-1:0] cfg_skew,
    input logic [2*`CPO_INTERVAL_W-1:0] cfg_interval,
    input logic [2*`CPO_WMARK_W-1:0] cfg_wmark,
    input logic [2*`CPO_RETRY_W-1:0] cfg_retry_limit,
    input logic [2*`CPO_IMG_W-1:0] cfg_img_words,
    input logic [2*4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log,
    input logic [2*`CPO_TMO_LOG_W-1:0] cfg_idle_log,
    input logic [1:0] cfg_load,
    input logic [1:0] mode_req_valid,
    input logic [2*`CPO_MODE_W-1:0] mode_req_mode,
    input logic [1:0] mode_req_ready,
    input logic [1:0] fault_clear,
    input logic [1:0] clear_ready,
    input logic [2*`CPO_MODE_W-1:0] st_mode,
    input logic [3:0] st_offline,
    input logic [3:0] ev_offline_deny,
    input logic [2*32-1:0] offline_deny_count,
    input logic [1:0] fault_event,
    input logic [1:0] fault_o,
    input logic [1:0] fault_valid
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
    logic setup_reg;
    logic was_reset_reg;

    assign access = s_apb_psel && s_apb_penable;

    // Track setup phases and the reset
    always @(posedge clk) begin
        was_reset_reg <= !rst_n;
        if (!rst_n) begin
            setup_reg <= 1'b0;
        end else begin
            setup_reg <= s_apb_psel && !s_apb_penable;
        end
    end

    // Check zero wait states
    a_no_wait :
    assert property (access && setup_reg |-> s_apb_pready);

    a_error_in_access :
    assert property (s_apb_pslverr |-> access && s_apb_pready);

    a_reset_not_ready :
    assert property (disable iff (1'b0) was_reset_reg && !rst_n |-> !s_apb_pready);

    // Check the fault rails
    a_rails_reset :
    assert property (disable iff (1'b0) was_reset_reg |-> fault_o == `CPO_FAULT_OK);

    a_rails_follow_records :
    assert property (fault_o == ((|fault_valid) ? `CPO_FAULT_FATAL : `CPO_FAULT_OK));

    for (genvar pair = 0; pair < 2; pair++) begin : g_pair
        localparam logic [`CPO_APB_ADDR_W-1:0] CLEAR_ADDR =
            `CPO_PAIR_BASE + pair * `CPO_PAIR_STRIDE + `CPO_REG_FAULT_CLEAR;

        localparam logic [`CPO_APB_ADDR_W-1:0] MODE_ADDR =
            `CPO_PAIR_BASE + pair * `CPO_PAIR_STRIDE + `CPO_REG_MODE_REQ;

        logic clear_access;
        logic mode_access;
        logic offline_any;

        assign clear_access = access && s_apb_pready && s_apb_pwrite && (s_apb_paddr == CLEAR_ADDR);
        assign mode_access = access && s_apb_pready && s_apb_pwrite && (s_apb_paddr == MODE_ADDR);
        assign offline_any = (st_offline[2*pair+:2] != 2'b00);

        // Refuse mode requests and clears while a core of the pair is offline
        a_offline_mode_refused :
        assert property (mode_access && offline_any |-> s_apb_pslverr && !mode_req_valid[pair]);

        a_offline_clear_refused :
        assert property (clear_access && offline_any |-> s_apb_pslverr && !fault_clear[pair]);

        // Count every denial, two in one cycle included
        a_offline_deny_count :
        assert property (disable iff ($sampled(reset_recent)) 1'b1 |=> offline_deny_count[pair*32+:32] ==
            $past(offline_deny_count[pair*32+:32]) + 32'($past(ev_offline_deny[2*pair])) +
            32'($past(ev_offline_deny[2*pair+1])));

        c_offline_refused :
        cover property ((mode_access || clear_access) && offline_any);

        // Check the request and clear pulses
        a_mode_req_in_access :
        assert property ( mode_req_valid[pair] |-> access && s_apb_pwrite && s_apb_pready &&
            mode_req_ready[pair] && !s_apb_pslverr);

        a_mode_req_value :
        assert property ( mode_req_valid[pair] |->
            mode_req_mode[pair*`CPO_MODE_W+:`CPO_MODE_W] inside {`CPO_MODE_SPLIT, `CPO_MODE_LOCK});

        a_mode_req_pulse :
        assert property (mode_req_valid[pair] |=> !mode_req_valid[pair]);

        a_clear_in_fault :
        assert property ( fault_clear[pair] |-> access && s_apb_pwrite && !s_apb_pslverr &&
            (s_apb_pwdata == 32'd1) && st_mode[pair*`CPO_MODE_W+:`CPO_MODE_W] == `CPO_MODE_FAULT &&
            clear_ready[pair]);

        // Check a new fault refuses the clear and keeps the record
        a_clear_refused :
        assert property (clear_access && !clear_ready[pair] |-> s_apb_pslverr && !fault_clear[pair]);

        a_clear_refused_keeps :
        assert property (clear_access && !clear_ready[pair] && fault_valid[pair] |=> fault_valid[pair]);

        a_clear_no_event :
        assert property (fault_clear[pair] |-> !fault_event[pair]);

        a_clear_pulse :
        assert property (fault_clear[pair] |=> !fault_clear[pair]);

        a_record_cleared :
        assert property (fault_clear[pair] |=> !fault_valid[pair]);

        a_record_set :
        assert property (fault_event[pair] |=> fault_valid[pair]);

        // Check active settings move only at a load and stay in range
        a_active_stable :
        assert property (disable iff ($sampled(reset_recent)) !cfg_load[pair] |=> $stable(
            {
                cfg_skew[pair*`CPO_SKEW_W+:`CPO_SKEW_W],
                cfg_interval[pair*`CPO_INTERVAL_W+:`CPO_INTERVAL_W],
                cfg_wmark[pair*`CPO_WMARK_W+:`CPO_WMARK_W],
                cfg_retry_limit[pair*`CPO_RETRY_W+:`CPO_RETRY_W],
                cfg_img_words[pair*`CPO_IMG_W+:`CPO_IMG_W],
                cfg_tmo_log[pair*4*`CPO_TMO_LOG_W+:4*`CPO_TMO_LOG_W],
                cfg_idle_log[pair*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]
            }
        ));

        a_skew_range :
        assert property ( cfg_skew[pair*`CPO_SKEW_W+:`CPO_SKEW_W] inside {[`CPO_SKEW_MIN : `CPO_SKEW_MAX]});

        a_interval_range :
        assert property ( cfg_interval[pair*`CPO_INTERVAL_W+:`CPO_INTERVAL_W]
            inside {[`CPO_INTERVAL_MIN : `CPO_INTERVAL_MAX]});

        a_wmark_range :
        assert property ( cfg_wmark[pair*`CPO_WMARK_W+:`CPO_WMARK_W] inside {[`CPO_WMARK_MIN : `CPO_WMARK_MAX]});

        a_img_range :
        assert property ( cfg_img_words[pair*`CPO_IMG_W+:`CPO_IMG_W] inside {[`CPO_IMG_MIN : `CPO_IMG_MAX]});

        a_idle_range :
        assert property ( cfg_idle_log[pair*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]
            inside {[`CPO_IDLE_LOG_MIN : `CPO_IDLE_LOG_MAX]});

        for (genvar class_index = 0; class_index < 4; class_index++) begin : g_class
            a_tmo_range :
            assert property ( cfg_tmo_log[(pair*4+class_index)*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]
                inside {[`CPO_TMO_LOG_MIN : `CPO_TMO_LOG_MAX]});
        end

        c_mode_refused :
        cover property (access && s_apb_pwrite && s_apb_pslverr && !mode_req_ready[pair]);

        c_clear :
        cover property (fault_clear[pair]);

        c_clear_meets_fault :
        cover property (clear_access && fault_valid[pair] && !clear_ready[pair] &&
            (st_mode[pair*`CPO_MODE_W+:`CPO_MODE_W] == `CPO_MODE_FAULT));

        c_load :
        cover property (cfg_load[pair]);
    end

    c_back_to_back :
    cover property (access ##1 (s_apb_psel && !s_apb_penable) ##1 access);

endmodule

bind cpo_regs cpo_regs_sva u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .cfg_skew(cfg_skew),
    .cfg_interval(cfg_interval),
    .cfg_wmark(cfg_wmark),
    .cfg_retry_limit(cfg_retry_limit),
    .cfg_img_words(cfg_img_words),
    .cfg_tmo_log(cfg_tmo_log),
    .cfg_idle_log(cfg_idle_log),
    .cfg_load(cfg_load),
    .mode_req_valid(mode_req_valid),
    .mode_req_mode(mode_req_mode),
    .mode_req_ready(mode_req_ready),
    .fault_clear(fault_clear),
    .clear_ready(clear_ready),
    .st_mode(st_mode),
    .st_offline(st_offline),
    .ev_offline_deny(ev_offline_deny),
    .offline_deny_count({g_pair[1].offline_deny_count_reg, g_pair[0].offline_deny_count_reg}),
    .fault_event(fault_event),
    .fault_o(fault_o),
    .fault_valid(fault_valid)
);
