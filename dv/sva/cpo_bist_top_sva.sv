// Logic BIST controller port checks

`include "cpo_bist_defs.vh"

module cpo_bist_top_sva (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_BIST_CORES-1:0] core_test_mode,
    input logic [`CPO_BIST_CORES-1:0] core_scan_en,
    input logic [`CPO_BIST_CORES-1:0] core_clk_en,
    input logic [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_in,
    input logic [`CPO_BIST_CORES-1:0] core_reset,
    input logic [`CPO_BIST_CORES-1:0] offline_req,
    input logic [`CPO_BIST_CORES-1:0] offline_ack,
    input logic [`CPO_BIST_CORES-1:0] offline_deny,
    input logic [`CPO_BIST_ID_W-1:0] m_axi_arid,
    input logic [`CPO_BIST_ADDR_W-1:0] m_axi_araddr,
    input logic [`CPO_BIST_LEN_W-1:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_arlock,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic [`CPO_BIST_APB_DATA_W-1:0] s_apb_prdata,
    input logic s_apb_pslverr,
    input logic irq_o,
    input logic [1:0] fault_o
);

    // Keep a core's scan input free for a few cycles after its handshake ends, because the test
    // is still busy until the last burst has returned and busy falls up to 3 cycles later.
    localparam logic [2:0] TAIL_CYCLES = 3'd5;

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

    logic seen_reset_reg = 1'b0;
    logic was_reset_reg = 1'b0;
    logic ar_fire;
    logic r_fire;
    logic [9:0] outstanding_reg;
    logic status_read;
    logic abort_write;
    logic aborted_reg;
    logic [`CPO_BIST_RES_W-1:0] status_result;
    logic [`CPO_BIST_STEP_ID_W-1:0] status_step;

    assign ar_fire = m_axi_arvalid && m_axi_arready;
    assign r_fire = m_axi_rvalid && m_axi_rready;
    assign status_read = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
        !s_apb_pslverr && (s_apb_paddr == `CPO_BIST_REG_STATUS);
    assign abort_write = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
        !s_apb_pslverr && (s_apb_paddr == `CPO_BIST_REG_CTRL) && s_apb_pwdata[1];
    assign status_result = s_apb_prdata[11:8];
    assign status_step = s_apb_prdata[7:4];

    // Track the reset and the beats asked for but not returned
    always @(posedge clk) begin
        was_reset_reg <= !rst_n;
        if (!rst_n) begin
            seen_reset_reg <= 1'b1;
            outstanding_reg <= '0;
            aborted_reg <= 1'b0;
        end else begin
            aborted_reg <= (offline_req != '0) && (aborted_reg || abort_write);
            outstanding_reg <= outstanding_reg + (ar_fire ? {2'b00, m_axi_arlen} + 10'd1 : 10'd0) -
                {9'd0, r_fire};
        end
    end

    // Check the outputs in reset
    a_reset_outputs :
    assert property (disable iff (1'b0) was_reset_reg |->
        core_test_mode == '0 && core_scan_en == '0 && core_clk_en == '1 &&
        core_scan_in == '0 && core_reset == '0 && offline_req == '0 &&
        !m_axi_arvalid && !m_axi_rready && !irq_o && fault_o == `CPO_BIST_FAULT_OK);

    a_pready_reset :
    assert property (disable iff (1'b0) was_reset_reg |-> !s_apb_pready);

    // Check the ready outputs from cycle 1 on
    a_pready_open :
    assert property (disable iff (1'b0) seen_reset_reg && !was_reset_reg |-> s_apb_pready);

    a_rready_open :
    assert property (disable iff (1'b0) seen_reset_reg && !was_reset_reg |-> m_axi_rready);

    // Check the dual-rail fault output
    a_fault_rails :
    assert property (disable iff (1'b0) seen_reset_reg |->
        fault_o == `CPO_BIST_FAULT_OK || fault_o == `CPO_BIST_FAULT_RAISED);

    // Check one offline request at a time
    a_one_request :
    assert property ($onehot0(offline_req));

    // Check the read address channel
    a_ar_len :
    assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd7);

    a_ar_aligned :
    assert property (m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0);

    a_ar_4k :
    assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

    a_ar_128_bytes :
    assert property (m_axi_arvalid |-> {6'd0, m_axi_araddr[6:4]} + {1'b0, m_axi_arlen} < 9'd8);

    a_ar_fixed :
    assert property (m_axi_arvalid |-> m_axi_arid == `CPO_BIST_AXI_ID && m_axi_arsize == 3'd4 &&
        m_axi_arburst == 2'b01 && !m_axi_arlock && m_axi_arcache == `CPO_BIST_ARCACHE &&
        m_axi_arprot == `CPO_BIST_ARPROT);

    a_ar_stable :
    assert property (disable iff ($sampled(reset_recent)) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
        $stable(m_axi_araddr) && $stable(m_axi_arlen));

    // Check the beats in flight against the stream buffer
    a_outstanding_max :
    assert property (outstanding_reg <= 10'd32);

    a_r_beat_asked :
    assert property (r_fire |-> outstanding_reg != '0);

    a_r_last_beat :
    assert property (r_fire && outstanding_reg == 10'd1 |-> m_axi_rlast);

    for (genvar core = 0; core < `CPO_BIST_CORES; core++) begin : g_core
        logic engaged;
        logic under_test;
        logic disturbed;
        logic capture_pulse;
        logic [`CPO_BIST_CHAINS-1:0] scan_in;
        logic answered_reg;
        logic entered_reg;
        logic reset_seen_reg;
        logic [2:0] tail_reg;

        assign engaged = offline_req[core] || offline_ack[core] || offline_deny[core];
        assign under_test = offline_req[core] && offline_ack[core];
        assign disturbed = core_test_mode[core] || core_scan_en[core] || !core_clk_en[core] ||
            core_reset[core];
        assign capture_pulse = core_test_mode[core] && !core_scan_en[core] && core_clk_en[core];
        assign scan_in = core_scan_in[core*`CPO_BIST_CHAINS+:`CPO_BIST_CHAINS];

        // Track the handshake, test mode and the core reset of this core
        always @(posedge clk) begin
            if (!rst_n) begin
                answered_reg <= 1'b0;
                entered_reg <= 1'b0;
                reset_seen_reg <= 1'b0;
                tail_reg <= '0;
            end else begin
                if (!offline_req[core]) begin
                    answered_reg <= 1'b0;
                    entered_reg <= 1'b0;
                    reset_seen_reg <= 1'b0;
                end else begin
                    answered_reg <= answered_reg || offline_ack[core] || offline_deny[core];
                    entered_reg <= entered_reg || core_test_mode[core];
                    reset_seen_reg <= reset_seen_reg || core_reset[core];
                end
                if (engaged || (tail_reg != '0 && outstanding_reg != '0)) begin
                    tail_reg <= TAIL_CYCLES;
                end else if (tail_reg != '0) begin
                    tail_reg <= tail_reg - 3'd1;
                end
            end
        end

        // Check that only the core in its handshake is touched
        a_undisturbed :
        assert property (disturbed |-> under_test);

        a_scan_in_quiet :
        assert property (scan_in != '0 |-> engaged || tail_reg != '0);

        a_clk_en_in_test :
        assert property (!core_clk_en[core] |-> core_test_mode[core]);

        a_scan_en_in_test :
        assert property (core_scan_en[core] |-> core_test_mode[core]);

        // Check the offline handshake
        a_req_falls_answered :
        assert property (disable iff ($sampled(reset_recent)) $fell(offline_req[core]) |-> answered_reg);

        a_req_rises_idle :
        assert property (disable iff ($sampled(reset_recent)) $rose(offline_req[core]) |->
            $past(!offline_ack[core] && !offline_deny[core]));

        a_deny_released :
        assert property (disable iff ($sampled(reset_recent)) offline_req[core] && $rose(offline_deny[core]) |->
            ##[1:2] !offline_req[core]);

        a_deny_no_test :
        assert property (offline_deny[core] |-> !core_test_mode[core]);

        // Check the entry into test mode
        a_enter_together :
        assert property (disable iff ($sampled(reset_recent)) $rose(core_test_mode[core]) |-> core_scan_en[core] && !core_clk_en[core]);

        // Check the settle of an ENTER that no abort cuts short
        // An abort written up to two cycles before test mode rises starts EXIT within the settle,
        // and the exit resets the core with its clock running.
        a_enter_settle :
        assert property (disable iff ($sampled(reset_recent)) $rose(core_test_mode[core]) && !aborted_reg |->
            !core_clk_en[core] [* 2]);

        // Check that a capture gives at most two pulses
        a_capture_pulses :
        assert property (capture_pulse [* 2] |=> !capture_pulse);

        // Check the core reset on exit
        a_reset_clock_running :
        assert property (core_reset[core] |->
            core_clk_en[core] && !core_test_mode[core] && !core_scan_en[core]);

        a_reset_on_exit :
        assert property (disable iff ($sampled(reset_recent)) $rose(core_reset[core]) |-> $fell(core_test_mode[core]));

        a_exit_resets :
        assert property (disable iff ($sampled(reset_recent)) $fell(core_test_mode[core]) |-> $rose(core_reset[core]));

        a_reset_length :
        assert property (disable iff ($sampled(reset_recent)) $rose(core_reset[core]) |->
            core_reset[core] [* `CPO_BIST_RESET_CYCLES] ##1 !core_reset[core]);

        a_req_falls_after_reset :
        assert property (disable iff ($sampled(reset_recent)) $fell(core_reset[core]) |-> offline_req[core] ##1 !offline_req[core]);

        a_req_held_until_reset :
        assert property (disable iff ($sampled(reset_recent)) $fell(offline_req[core]) && entered_reg |->
            reset_seen_reg && $past(!core_reset[core]));

        // Cover the handshake and the capture at each core
        c_offline_ack :
        cover property (disable iff ($sampled(reset_recent)) offline_req[core] && $rose(offline_ack[core]));

        c_offline_deny :
        cover property (disable iff ($sampled(reset_recent)) offline_req[core] && $rose(offline_deny[core]));

        c_test_mode :
        cover property (disable iff ($sampled(reset_recent)) $rose(core_test_mode[core]));

        c_one_pulse :
        cover property (!capture_pulse ##1 capture_pulse ##1 !capture_pulse);

        c_two_pulses :
        cover property (!capture_pulse ##1 capture_pulse [* 2] ##1 !capture_pulse);

        c_core_reset :
        cover property (disable iff ($sampled(reset_recent)) $fell(core_reset[core]));
    end

    // Cover the read channel
    c_ar_stall :
    cover property (m_axi_arvalid && !m_axi_arready);

    c_buffer_full :
    cover property (outstanding_reg == 10'd32);

    c_read_error :
    cover property (r_fire && m_axi_rresp[1]);

    // Cover every result as read in STATUS
    c_result_none :
    cover property (status_read && status_result == `CPO_BIST_RES_NONE);

    c_result_pass :
    cover property (status_read && status_result == `CPO_BIST_RES_PASS);

    c_result_sig_fail :
    cover property (status_read && status_result == `CPO_BIST_RES_SIG_FAIL);

    c_result_chain_fail :
    cover property (status_read && status_result == `CPO_BIST_RES_CHAIN_FAIL);

    c_result_denied :
    cover property (status_read && status_result == `CPO_BIST_RES_DENIED);

    c_result_offline_timeout :
    cover property (status_read && status_result == `CPO_BIST_RES_OFFLINE_TMO);

    c_result_fetch_error :
    cover property (status_read && status_result == `CPO_BIST_RES_FETCH_ERROR);

    c_result_fetch_timeout :
    cover property (status_read && status_result == `CPO_BIST_RES_FETCH_TMO);

    c_result_aborted :
    cover property (status_read && status_result == `CPO_BIST_RES_ABORTED);

    // Cover every step as read in STATUS
    c_step_idle :
    cover property (status_read && status_step == `CPO_BIST_ST_IDLE);

    c_step_offline :
    cover property (status_read && status_step == `CPO_BIST_ST_OFFLINE);

    c_step_enter :
    cover property (status_read && status_step == `CPO_BIST_ST_ENTER);

    c_step_chain :
    cover property (status_read && status_step == `CPO_BIST_ST_CHAIN);

    c_step_load :
    cover property (status_read && status_step == `CPO_BIST_ST_LOAD);

    c_step_capture :
    cover property (status_read && status_step == `CPO_BIST_ST_CAPTURE);

    c_step_unload :
    cover property (status_read && status_step == `CPO_BIST_ST_UNLOAD);

    c_step_compare :
    cover property (status_read && status_step == `CPO_BIST_ST_COMPARE);

    c_step_exit :
    cover property (status_read && status_step == `CPO_BIST_ST_EXIT);

    c_step_online :
    cover property (status_read && status_step == `CPO_BIST_ST_ONLINE);

    c_step_drain :
    cover property (status_read && status_step == `CPO_BIST_ST_DRAIN);

endmodule

bind cpo_bist_top cpo_bist_top_sva u_top_sva (
    .clk(clk),
    .rst_n(rst_n),
    .core_test_mode(core_test_mode),
    .core_scan_en(core_scan_en),
    .core_clk_en(core_clk_en),
    .core_scan_in(core_scan_in),
    .core_reset(core_reset),
    .offline_req(offline_req),
    .offline_ack(offline_ack),
    .offline_deny(offline_deny),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .irq_o(irq_o),
    .fault_o(fault_o)
);
