// Logic BIST controller proof checks

`include "cpo_bist_defs.vh"

module cpo_bist_props_sva (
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
    input logic [`CPO_BIST_LEN_W-1:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic busy,
    input logic [`CPO_BIST_MODE_W-1:0] act_mode,
    input logic act_chain_first,
    input logic [`CPO_BIST_PULSES_W-1:0] act_pulses,
    input logic [`CPO_BIST_SETTLE_W-1:0] act_settle,
    input logic [`CPO_BIST_DIVIDER_W-1:0] act_divider,
    input logic [`CPO_BIST_INIT_W-1:0] act_init,
    input logic [`CPO_BIST_LENGTH_W-1:0] act_length,
    input logic [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    input logic [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch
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

    localparam int CORES = `CPO_BIST_CORES;
    localparam int CHAINS = `CPO_BIST_CHAINS;
    localparam int RESET_CYCLES = `CPO_BIST_RESET_CYCLES;

    default clocking cb @(posedge clk);
    endclocking

    logic seen_reset_reg = 1'b0;

    always @(posedge clk) begin
        if (!rst_n) seen_reset_reg <= 1'b1;
    end

    // Track the longest answer and read latency seen so far
    longint answer_max;
    longint read_max;
    longint beats_owed;
    longint read_wait;
    longint ar_wait;
    longint answer_wait[CORES];

    always @(posedge clk) begin
        if (!rst_n) begin
            beats_owed <= 0;
            read_wait <= 0;
            ar_wait <= 0;
            for (int core = 0; core < CORES; core++) answer_wait[core] <= 0;
        end else begin
            beats_owed <= beats_owed + ((m_axi_arvalid && m_axi_arready) ? m_axi_arlen + 1 : 0) -
                ((m_axi_rvalid && m_axi_rready) ? 1 : 0);
            read_wait <= ((beats_owed != 0) && !(m_axi_rvalid && m_axi_rready)) ? read_wait + 1 : 0;
            ar_wait <= (m_axi_arvalid && !m_axi_arready) ? ar_wait + 1 : 0;
            for (int core = 0; core < CORES; core++) begin
                if ((offline_req[core] && !offline_ack[core] && !offline_deny[core]) ||
                    (!offline_req[core] && (offline_ack[core] || offline_deny[core])))
                    answer_wait[core] <= answer_wait[core] + 1;
                else answer_wait[core] <= 0;
            end
        end
    end

    always_comb begin
        answer_max = 1;
        read_max   = 1;
        if (read_wait + 1 > read_max) read_max = read_wait + 1;
        if (ar_wait + 1 > read_max) read_max = ar_wait + 1;
        for (int core = 0; core < CORES; core++) begin
            if (answer_wait[core] + 1 > answer_max) answer_max = answer_wait[core] + 1;
        end
    end

    longint answer_limit;
    longint read_limit;

    always @(posedge clk) begin
        if (!rst_n) begin
            answer_limit <= 1;
            read_limit   <= 1;
        end else begin
            if (answer_max > answer_limit) answer_limit <= answer_max;
            if (read_max > read_limit) read_limit <= read_max;
        end
    end

    // Count the busy cycles and bound them for the settings in force
    longint busy_count;
    longint divider;
    longint load_steps;
    longint load_time;
    longint capture_time;
    longint unload_time;
    longint chain_time;
    longint drain_time;
    longint busy_bound;
    logic   det;

    always @(posedge clk) begin
        if (!rst_n || !busy) busy_count <= 0;
        else busy_count <= busy_count + 1;
    end

    always_comb begin
        det = (act_mode == `CPO_BIST_MODE_DET);
        divider = act_divider;
        load_steps = (det ? act_init : 0) + act_length + `CPO_BIST_PIPE;
        load_time = load_steps * (divider + (det ? (longint'(1) << act_tmo_fetch) + 4 : 0));
        capture_time = 2 * act_settle + act_pulses;
        unload_time = (act_length + `CPO_BIST_PIPE) * divider;
        chain_time = ((act_mode == `CPO_BIST_MODE_CHAIN) || act_chain_first) ?
            (2 * act_length + `CPO_BIST_PIPE) * divider + 3 : 0;
        drain_time = 33 * read_limit;
        busy_bound = 2 * answer_limit + 40 + act_settle + chain_time +
            act_patterns * (load_time + capture_time) + unload_time + drain_time;
    end

    for (genvar core = 0; core < CORES; core++) begin : g_core
        logic answered_reg;
        logic entered_reg;
        logic reset_done_reg;
        int   reset_run_reg;
        logic in_test;
        logic reset_cycle;

        assign in_test = offline_req[core] && offline_ack[core];
        assign reset_cycle = core_reset[core] && core_clk_en[core] && !core_test_mode[core] &&
            !core_scan_en[core];

        // Follow the handshake, test mode and exit reset of this core
        always @(posedge clk) begin
            if (!rst_n || !offline_req[core]) begin
                answered_reg <= 1'b0;
                entered_reg <= 1'b0;
                reset_done_reg <= 1'b0;
                reset_run_reg <= 0;
            end else begin
                if (offline_ack[core] || offline_deny[core]) answered_reg <= 1'b1;
                if (core_test_mode[core]) begin
                    entered_reg <= 1'b1;
                    reset_done_reg <= 1'b0;
                    reset_run_reg <= 0;
                end else if (reset_cycle) begin
                    reset_run_reg <= reset_run_reg + 1;
                end else begin
                    if (reset_run_reg == RESET_CYCLES) reset_done_reg <= 1'b1;
                    reset_run_reg <= 0;
                end
            end
        end

        // Handshake order
        a_req_falls_answered :
        assert property (disable iff ($sampled(reset_recent))
            $fell(offline_req[core]) |-> answered_reg);

        a_req_rises_clear :
        assert property (disable iff ($sampled(reset_recent)) $rose(
            offline_req[core]
        ) |-> $past(
            !offline_ack[core] && !offline_deny[core]
        ));

        // Exit reset before the release
        a_exit_reset_done :
        assert property (disable iff ($sampled(reset_recent)) $fell(
            offline_req[core]
        ) && entered_reg |-> reset_done_reg && !core_reset[core]);

        a_reset_clocked :
        assert property (disable iff (!$sampled(rst_n)) core_reset[core] |-> reset_cycle);

        a_reset_length :
        assert property (disable iff (!$sampled(rst_n))
            reset_cycle |-> reset_run_reg < RESET_CYCLES);

        // Functional values outside the core's own test
        a_untouched :
        assert property (disable iff (1'b0) seen_reset_reg && !in_test |->
            !core_test_mode[core] && !core_scan_en[core] && core_clk_en[core] &&
            core_scan_in[core*CHAINS+:CHAINS] == '0 && !core_reset[core]);

        a_clock_gated_in_test :
        assert property (disable iff (1'b0) seen_reset_reg && !core_clk_en[core] |->
            core_test_mode[core]);

        c_exit_release :
        cover property (disable iff ($sampled(reset_recent))
            $fell(offline_req[core]) && entered_reg);
    end

    // Check that every test ends within its bound
    a_busy_bound :
    assert property (disable iff (!$sampled(rst_n)) busy |-> busy_count <= busy_bound);

endmodule

bind cpo_bist_top cpo_bist_props_sva u_props_sva (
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
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .busy(u_regs.busy_reg),
    .act_mode(act_mode),
    .act_chain_first(act_chain_first),
    .act_pulses(act_pulses),
    .act_settle(act_settle),
    .act_divider(act_divider),
    .act_init(act_init),
    .act_length(act_length),
    .act_patterns(act_patterns),
    .act_tmo_fetch(act_tmo_fetch)
);
