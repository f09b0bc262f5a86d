// Logic BIST controller top level

`include "cpo_bist_defs.vh"

module cpo_bist_top (
    input wire clk,
    input wire rst_n,

    // Core test ports
    output wire [`CPO_BIST_CORES-1:0] core_test_mode,
    output wire [`CPO_BIST_CORES-1:0] core_scan_en,
    output wire [`CPO_BIST_CORES-1:0] core_clk_en,
    output wire [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_in,
    input wire [`CPO_BIST_CORES*`CPO_BIST_CHAINS-1:0] core_scan_out,
    output wire [`CPO_BIST_CORES-1:0] core_reset,

    // Offline handshake
    output wire [`CPO_BIST_CORES-1:0] offline_req,
    input  wire [`CPO_BIST_CORES-1:0] offline_ack,
    input  wire [`CPO_BIST_CORES-1:0] offline_deny,

    // AXI4 read master
    output wire [`CPO_BIST_ID_W-1:0] m_axi_arid,
    output wire [`CPO_BIST_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_BIST_LEN_W-1:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`CPO_BIST_ID_W-1:0] m_axi_rid,
    input wire [`CPO_BIST_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`CPO_BIST_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`CPO_BIST_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [`CPO_BIST_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pslverr,

    // Interrupt and dual-rail fault
    output wire irq_o,
    output wire [1:0] fault_o
);

    // Commands and active settings
    wire cmd_start;
    wire cmd_abort;
    wire [`CPO_BIST_CORE_W-1:0] act_core;
    wire [`CPO_BIST_MODE_W-1:0] act_mode;
    wire act_chain_first;
    wire [`CPO_BIST_PULSES_W-1:0] act_pulses;
    wire [`CPO_BIST_SETTLE_W-1:0] act_settle;
    wire [`CPO_BIST_DIVIDER_W-1:0] act_divider;
    wire [`CPO_BIST_INIT_W-1:0] act_init;
    wire [`CPO_BIST_LENGTH_W-1:0] act_length;
    wire [`CPO_BIST_PATTERNS_W-1:0] act_patterns;
    wire [`CPO_BIST_STATE_W-1:0] act_seed;
    wire [`CPO_BIST_CHAINS-1:0] act_mask;
    wire [`CPO_BIST_BEAT_IDX_W-1:0] act_base;
    wire [`CPO_BIST_STATE_W-1:0] act_expect;
    wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_offline;
    wire [`CPO_BIST_TMO_LOG_W-1:0] act_tmo_fetch;

    // Sequencer status
    wire seq_idle;
    wire seq_pending;
    wire [`CPO_BIST_STEP_ID_W-1:0] seq_step;
    wire test_done;
    wire [`CPO_BIST_RES_W-1:0] test_result;

    // Sequencer and waveform handshake
    wire run_start;
    wire run_exit;
    wire run_done;
    wire exit_done;
    wire step_wait;
    wire [`CPO_BIST_STEP_ID_W-1:0] occ_step;

    // Test port values for the next cycle
    wire test_mode_next;
    wire scan_en_next;
    wire clk_en_next;
    wire core_reset_next;

    // Scan path controls
    wire strobe;
    wire init_step;
    wire take;
    wire [1:0] src_sel;
    wire gen_seed;
    wire gen_clear;
    wire inject_en;
    wire test_start;
    wire misr_clear;
    wire misr_en;
    wire chain_check;
    wire [`CPO_BIST_PATTERNS_W-1:0] patterns_done;

    // Pattern fetch
    wire fetch_start;
    wire fetch_stop;
    wire [`CPO_BIST_CHANNELS-1:0] slice;
    wire stream_ready;
    wire fetch_error;
    wire fetch_idle;

    // Scan data and response
    wire [`CPO_BIST_CHAINS-1:0] stim;
    wire [`CPO_BIST_CHAINS-1:0] scan_out;
    wire [`CPO_BIST_STATE_W-1:0] signature;
    wire chain_fail;
    wire [`CPO_BIST_CHAIN_IDX_W-1:0] fail_first;
    wire [`CPO_BIST_CHAIN_CNT_W-1:0] fail_count;

    // Registers
    cpo_bist_regs u_regs (
        .clk(clk),
        .rst_n(rst_n),
        .s_apb_psel(s_apb_psel),
        .s_apb_penable(s_apb_penable),
        .s_apb_pwrite(s_apb_pwrite),
        .s_apb_paddr(s_apb_paddr),
        .s_apb_pwdata(s_apb_pwdata),
        .s_apb_pstrb(s_apb_pstrb),
        .s_apb_pprot(s_apb_pprot),
        .s_apb_pready(s_apb_pready),
        .s_apb_prdata(s_apb_prdata),
        .s_apb_pslverr(s_apb_pslverr),
        .cmd_start(cmd_start),
        .cmd_abort(cmd_abort),
        .seq_idle(seq_idle),
        .seq_pending(seq_pending),
        .seq_step(seq_step),
        .test_done(test_done),
        .test_result(test_result),
        .patterns_done(patterns_done),
        .fail_first(fail_first),
        .fail_count(fail_count),
        .signature(signature),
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

    // Test sequencer
    cpo_bist_seq u_seq (
        .clk(clk),
        .rst_n(rst_n),
        .cmd_start(cmd_start),
        .cmd_abort(cmd_abort),
        .act_core(act_core),
        .act_mode(act_mode),
        .act_expect(act_expect),
        .act_tmo_offline(act_tmo_offline),
        .act_tmo_fetch(act_tmo_fetch),
        .offline_req(offline_req),
        .offline_ack(offline_ack),
        .offline_deny(offline_deny),
        .run_start(run_start),
        .run_exit(run_exit),
        .run_done(run_done),
        .exit_done(exit_done),
        .step_wait(step_wait),
        .occ_step(occ_step),
        .fetch_start(fetch_start),
        .fetch_stop(fetch_stop),
        .fetch_error(fetch_error),
        .fetch_idle(fetch_idle),
        .signature(signature),
        .chain_fail(chain_fail),
        .seq_idle(seq_idle),
        .seq_pending(seq_pending),
        .seq_step(seq_step),
        .test_done(test_done),
        .test_result(test_result)
    );

    // Test waveform
    cpo_bist_occ u_occ (
        .clk(clk),
        .rst_n(rst_n),
        .cmd_start(cmd_start),
        .run_start(run_start),
        .run_exit(run_exit),
        .act_mode(act_mode),
        .act_chain_first(act_chain_first),
        .act_pulses(act_pulses),
        .act_settle(act_settle),
        .act_divider(act_divider),
        .act_init(act_init),
        .act_length(act_length),
        .act_patterns(act_patterns),
        .stream_ready(stream_ready),
        .chain_fail(chain_fail),
        .test_mode_next(test_mode_next),
        .scan_en_next(scan_en_next),
        .clk_en_next(clk_en_next),
        .core_reset_next(core_reset_next),
        .strobe(strobe),
        .init_step(init_step),
        .take(take),
        .src_sel(src_sel),
        .gen_seed(gen_seed),
        .gen_clear(gen_clear),
        .inject_en(inject_en),
        .test_start(test_start),
        .misr_clear(misr_clear),
        .misr_en(misr_en),
        .chain_check(chain_check),
        .patterns_done(patterns_done),
        .run_done(run_done),
        .exit_done(exit_done),
        .step_wait(step_wait),
        .occ_step(occ_step)
    );

    // Stimulus
    cpo_bist_stim u_stim (
        .clk(clk),
        .rst_n(rst_n),
        .act_seed(act_seed),
        .test_start(test_start),
        .src_sel(src_sel),
        .gen_seed(gen_seed),
        .gen_clear(gen_clear),
        .inject_en(inject_en),
        .strobe(strobe),
        .init_step(init_step),
        .slice(slice),
        .stim(stim)
    );

    // Response
    cpo_bist_resp u_resp (
        .clk(clk),
        .rst_n(rst_n),
        .act_mask(act_mask),
        .test_start(test_start),
        .misr_clear(misr_clear),
        .strobe(strobe),
        .misr_en(misr_en),
        .chain_check(chain_check),
        .scan_out(scan_out),
        .signature(signature),
        .chain_fail(chain_fail),
        .fail_first(fail_first),
        .fail_count(fail_count)
    );

    // Pattern fetch
    cpo_bist_fetch u_fetch (
        .clk(clk),
        .rst_n(rst_n),
        .act_base(act_base),
        .act_patterns(act_patterns),
        .act_length(act_length),
        .act_init(act_init),
        .fetch_start(fetch_start),
        .fetch_stop(fetch_stop),
        .take(take),
        .slice(slice),
        .stream_ready(stream_ready),
        .fetch_error(fetch_error),
        .idle(fetch_idle),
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
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready)
    );

    // Core test ports
    cpo_bist_port u_port (
        .clk(clk),
        .rst_n(rst_n),
        .act_core(act_core),
        .test_mode_next(test_mode_next),
        .scan_en_next(scan_en_next),
        .clk_en_next(clk_en_next),
        .core_reset_next(core_reset_next),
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

endmodule
