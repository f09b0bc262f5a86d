// Chirripo-DCLS top level

`include "cpo_defs.vh"

module cpo_top #(
    parameter LINES = `CPO_LINES,
    parameter MAX_SKEW = `CPO_SKEW_MAX
) (
    input wire clk,
    input wire rst_n,

    // Core AXI4 slave ports
    input wire [4*`CPO_ID_W-1:0] s_axi_awid,
    input wire [4*`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [4*`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [4*`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [4*`CPO_BURST_W-1:0] s_axi_awburst,
    input wire [4-1:0] s_axi_awlock,
    input wire [4*`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [4*`CPO_PROT_W-1:0] s_axi_awprot,
    input wire [4-1:0] s_axi_awvalid,
    output wire [4-1:0] s_axi_awready,
    input wire [4*`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [4*`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire [4-1:0] s_axi_wlast,
    input wire [4-1:0] s_axi_wvalid,
    output wire [4-1:0] s_axi_wready,
    output wire [4*`CPO_ID_W-1:0] s_axi_bid,
    output wire [4*`CPO_RESP_W-1:0] s_axi_bresp,
    output wire [4-1:0] s_axi_bvalid,
    input wire [4-1:0] s_axi_bready,
    input wire [4*`CPO_ID_W-1:0] s_axi_arid,
    input wire [4*`CPO_ADDR_W-1:0] s_axi_araddr,
    input wire [4*`CPO_LEN_W-1:0] s_axi_arlen,
    input wire [4*`CPO_SIZE_W-1:0] s_axi_arsize,
    input wire [4*`CPO_BURST_W-1:0] s_axi_arburst,
    input wire [4-1:0] s_axi_arlock,
    input wire [4*`CPO_CACHE_W-1:0] s_axi_arcache,
    input wire [4*`CPO_PROT_W-1:0] s_axi_arprot,
    input wire [4-1:0] s_axi_arvalid,
    output wire [4-1:0] s_axi_arready,
    output wire [4*`CPO_ID_W-1:0] s_axi_rid,
    output wire [4*`CPO_DATA_W-1:0] s_axi_rdata,
    output wire [4*`CPO_RESP_W-1:0] s_axi_rresp,
    output wire [4-1:0] s_axi_rlast,
    output wire [4-1:0] s_axi_rvalid,
    input wire [4-1:0] s_axi_rready,

    // Retire ports
    input wire [4*`CPO_RET_SLOTS-1:0] core_ret_valid,
    input wire [4*`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] core_ret_pc,
    input wire [4*`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] core_ret_insn,
    input wire [4*`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] core_ret_rd,
    input wire [4*`CPO_RET_SLOTS-1:0] core_ret_wen,
    input wire [4*`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] core_ret_wdata,

    // Drain and flush handshakes
    output wire [4-1:0] core_drain_req,
    input  wire [4-1:0] core_drain_ack,
    output wire [4-1:0] core_flush_req,
    input  wire [4-1:0] core_flush_ack,

    // State ports
    output wire [4-1:0] core_st_valid,
    input wire [4-1:0] core_st_ready,
    output wire [4-1:0] core_st_write,
    output wire [4*`CPO_ST_ADDR_W-1:0] core_st_addr,
    output wire [4*`CPO_ST_DATA_W-1:0] core_st_wdata,
    input wire [4-1:0] core_st_rvalid,
    input wire [4*`CPO_ST_DATA_W-1:0] core_st_rdata,

    // Offline handshakes
    input  wire [4-1:0] offline_req,
    output wire [4-1:0] offline_ack,
    output wire [4-1:0] offline_deny,

    // Interrupts
    input  wire [4*`CPO_IRQ_W-1:0] irq_i,
    output wire [4*`CPO_IRQ_W-1:0] core_irq_o,

    // Fabric AXI4 master ports
    output wire [2*`CPO_FID_W-1:0] m_axi_awid,
    output wire [2*`CPO_ADDR_W-1:0] m_axi_awaddr,
    output wire [2*`CPO_LEN_W-1:0] m_axi_awlen,
    output wire [2*`CPO_SIZE_W-1:0] m_axi_awsize,
    output wire [2*`CPO_BURST_W-1:0] m_axi_awburst,
    output wire [2-1:0] m_axi_awlock,
    output wire [2*`CPO_CACHE_W-1:0] m_axi_awcache,
    output wire [2*`CPO_PROT_W-1:0] m_axi_awprot,
    output wire [2-1:0] m_axi_awvalid,
    input wire [2-1:0] m_axi_awready,
    output wire [2*`CPO_DATA_W-1:0] m_axi_wdata,
    output wire [2*`CPO_STRB_W-1:0] m_axi_wstrb,
    output wire [2-1:0] m_axi_wlast,
    output wire [2-1:0] m_axi_wvalid,
    input wire [2-1:0] m_axi_wready,
    input wire [2*`CPO_FID_W-1:0] m_axi_bid,
    input wire [2*`CPO_RESP_W-1:0] m_axi_bresp,
    input wire [2-1:0] m_axi_bvalid,
    output wire [2-1:0] m_axi_bready,
    output wire [2*`CPO_FID_W-1:0] m_axi_arid,
    output wire [2*`CPO_ADDR_W-1:0] m_axi_araddr,
    output wire [2*`CPO_LEN_W-1:0] m_axi_arlen,
    output wire [2*`CPO_SIZE_W-1:0] m_axi_arsize,
    output wire [2*`CPO_BURST_W-1:0] m_axi_arburst,
    output wire [2-1:0] m_axi_arlock,
    output wire [2*`CPO_CACHE_W-1:0] m_axi_arcache,
    output wire [2*`CPO_PROT_W-1:0] m_axi_arprot,
    output wire [2-1:0] m_axi_arvalid,
    input wire [2-1:0] m_axi_arready,
    input wire [2*`CPO_FID_W-1:0] m_axi_rid,
    input wire [2*`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [2*`CPO_RESP_W-1:0] m_axi_rresp,
    input wire [2-1:0] m_axi_rlast,
    input wire [2-1:0] m_axi_rvalid,
    output wire [2-1:0] m_axi_rready,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`CPO_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`CPO_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`CPO_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [`CPO_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pslverr,

    // Dual-rail fault
    output wire [1:0] fault_o
);

    // Register file outputs per pair
    wire [2*`CPO_SKEW_W-1:0] cfg_skew;
    wire [2*`CPO_INTERVAL_W-1:0] cfg_interval;
    wire [2*`CPO_WMARK_W-1:0] cfg_wmark;
    wire [2*`CPO_RETRY_W-1:0] cfg_retry_limit;
    wire [2*`CPO_IMG_W-1:0] cfg_img_words;
    wire [2*4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log;
    wire [2*2*`CPO_TMO_LOG_W-1:0] cfg_tmo_written;
    wire [2*`CPO_TMO_LOG_W-1:0] cfg_idle_log;
    wire [2*`CPO_BOOT_W-1:0] cfg_boot;
    wire [2*`CPO_BOOT_W-1:0] cfg_pboot;
    wire [1:0] cfg_load;
    wire [1:0] mode_req_valid;
    wire [2*`CPO_MODE_W-1:0] mode_req_mode;
    wire [1:0] mode_req_ready;
    wire [1:0] fault_clear;
    wire [1:0] clear_ready;

    // Pair status and events
    wire [2*`CPO_MODE_W-1:0] st_mode;
    wire [2*`CPO_PH_W-1:0] st_phase;
    wire [1:0] st_queued;
    wire [2*`CPO_MODE_W-1:0] st_queued_mode;
    wire [3:0] st_offline;
    wire [3:0] ev_offline_deny;
    wire [1:0] ev_ckpt;
    wire [1:0] ev_rollback;
    wire [1:0] ev_entry;
    wire [1:0] ev_exit;
    wire [1:0] ev_proterr;
    wire [1:0] ev_selftest;
    wire [1:0] fault_event;
    wire [2*`CPO_CAUSE_W-1:0] fault_cause;
    wire [2*32-1:0] fault_detail;
    wire [1:0] mismatch_event;
    wire [2*`CPO_LANES-1:0] mismatch_lanes;

    wire [4*`CPO_IRQ_W-1:0] irq_sync;

    // Interrupt synchronizers
    cpo_sync #(
        .WIDTH(4 * `CPO_IRQ_W)
    ) u_irq_sync (
        .clk(clk),
        .rst_n(rst_n),
        .d(irq_i),
        .q(irq_sync)
    );

    // Registers
    cpo_regs u_regs (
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
        .cfg_skew(cfg_skew),
        .cfg_interval(cfg_interval),
        .cfg_wmark(cfg_wmark),
        .cfg_retry_limit(cfg_retry_limit),
        .cfg_img_words(cfg_img_words),
        .cfg_tmo_log(cfg_tmo_log),
        .cfg_tmo_written(cfg_tmo_written),
        .cfg_idle_log(cfg_idle_log),
        .cfg_boot(cfg_boot),
        .cfg_pboot(cfg_pboot),
        .cfg_load(cfg_load),
        .mode_req_valid(mode_req_valid),
        .mode_req_mode(mode_req_mode),
        .mode_req_ready(mode_req_ready),
        .fault_clear(fault_clear),
        .clear_ready(clear_ready),
        .st_mode(st_mode),
        .st_phase(st_phase),
        .st_queued(st_queued),
        .st_queued_mode(st_queued_mode),
        .st_offline(st_offline),
        .ev_offline_deny(ev_offline_deny),
        .ev_ckpt(ev_ckpt),
        .ev_rollback(ev_rollback),
        .ev_entry(ev_entry),
        .ev_exit(ev_exit),
        .ev_proterr(ev_proterr),
        .ev_selftest(ev_selftest),
        .fault_event(fault_event),
        .fault_cause(fault_cause),
        .fault_detail(fault_detail),
        .mismatch_event(mismatch_event),
        .mismatch_lanes(mismatch_lanes),
        .fault_o(fault_o)
    );

    // Core pairs
    genvar p;
    generate
        for (p = 0; p < 2; p = p + 1) begin : g_pair
            cpo_pair #(
                .LINES(LINES),
                .MAX_SKEW(MAX_SKEW)
            ) u_pair (
                .clk(clk),
                .rst_n(rst_n),
                .s_axi_awid(s_axi_awid[2*p*`CPO_ID_W+:2*`CPO_ID_W]),
                .s_axi_awaddr(s_axi_awaddr[2*p*`CPO_ADDR_W+:2*`CPO_ADDR_W]),
                .s_axi_awlen(s_axi_awlen[2*p*`CPO_LEN_W+:2*`CPO_LEN_W]),
                .s_axi_awsize(s_axi_awsize[2*p*`CPO_SIZE_W+:2*`CPO_SIZE_W]),
                .s_axi_awburst(s_axi_awburst[2*p*`CPO_BURST_W+:2*`CPO_BURST_W]),
                .s_axi_awlock(s_axi_awlock[2*p+:2]),
                .s_axi_awcache(s_axi_awcache[2*p*`CPO_CACHE_W+:2*`CPO_CACHE_W]),
                .s_axi_awprot(s_axi_awprot[2*p*`CPO_PROT_W+:2*`CPO_PROT_W]),
                .s_axi_awvalid(s_axi_awvalid[2*p+:2]),
                .s_axi_awready(s_axi_awready[2*p+:2]),
                .s_axi_wdata(s_axi_wdata[2*p*`CPO_DATA_W+:2*`CPO_DATA_W]),
                .s_axi_wstrb(s_axi_wstrb[2*p*`CPO_STRB_W+:2*`CPO_STRB_W]),
                .s_axi_wlast(s_axi_wlast[2*p+:2]),
                .s_axi_wvalid(s_axi_wvalid[2*p+:2]),
                .s_axi_wready(s_axi_wready[2*p+:2]),
                .s_axi_bid(s_axi_bid[2*p*`CPO_ID_W+:2*`CPO_ID_W]),
                .s_axi_bresp(s_axi_bresp[2*p*`CPO_RESP_W+:2*`CPO_RESP_W]),
                .s_axi_bvalid(s_axi_bvalid[2*p+:2]),
                .s_axi_bready(s_axi_bready[2*p+:2]),
                .s_axi_arid(s_axi_arid[2*p*`CPO_ID_W+:2*`CPO_ID_W]),
                .s_axi_araddr(s_axi_araddr[2*p*`CPO_ADDR_W+:2*`CPO_ADDR_W]),
                .s_axi_arlen(s_axi_arlen[2*p*`CPO_LEN_W+:2*`CPO_LEN_W]),
                .s_axi_arsize(s_axi_arsize[2*p*`CPO_SIZE_W+:2*`CPO_SIZE_W]),
                .s_axi_arburst(s_axi_arburst[2*p*`CPO_BURST_W+:2*`CPO_BURST_W]),
                .s_axi_arlock(s_axi_arlock[2*p+:2]),
                .s_axi_arcache(s_axi_arcache[2*p*`CPO_CACHE_W+:2*`CPO_CACHE_W]),
                .s_axi_arprot(s_axi_arprot[2*p*`CPO_PROT_W+:2*`CPO_PROT_W]),
                .s_axi_arvalid(s_axi_arvalid[2*p+:2]),
                .s_axi_arready(s_axi_arready[2*p+:2]),
                .s_axi_rid(s_axi_rid[2*p*`CPO_ID_W+:2*`CPO_ID_W]),
                .s_axi_rdata(s_axi_rdata[2*p*`CPO_DATA_W+:2*`CPO_DATA_W]),
                .s_axi_rresp(s_axi_rresp[2*p*`CPO_RESP_W+:2*`CPO_RESP_W]),
                .s_axi_rlast(s_axi_rlast[2*p+:2]),
                .s_axi_rvalid(s_axi_rvalid[2*p+:2]),
                .s_axi_rready(s_axi_rready[2*p+:2]),
                .core_ret_valid(core_ret_valid[2*p*`CPO_RET_SLOTS+:2*`CPO_RET_SLOTS]),
                .core_ret_pc(core_ret_pc[2*p*`CPO_RET_SLOTS*`CPO_RET_PC_W +: 2*`CPO_RET_SLOTS*`CPO_RET_PC_W]),
                .core_ret_insn(core_ret_insn[2*p*`CPO_RET_SLOTS*`CPO_RET_INSN_W +: 2*`CPO_RET_SLOTS*`CPO_RET_INSN_W]),
                .core_ret_rd(core_ret_rd[2*p*`CPO_RET_SLOTS*`CPO_RET_RD_W +: 2*`CPO_RET_SLOTS*`CPO_RET_RD_W]),
                .core_ret_wen(core_ret_wen[2*p*`CPO_RET_SLOTS+:2*`CPO_RET_SLOTS]),
                .core_ret_wdata(core_ret_wdata[2*p*`CPO_RET_SLOTS*`CPO_RET_DATA_W +: 2*`CPO_RET_SLOTS*`CPO_RET_DATA_W]),
                .core_drain_req(core_drain_req[2*p+:2]),
                .core_drain_ack(core_drain_ack[2*p+:2]),
                .core_flush_req(core_flush_req[2*p+:2]),
                .core_flush_ack(core_flush_ack[2*p+:2]),
                .core_st_valid(core_st_valid[2*p+:2]),
                .core_st_ready(core_st_ready[2*p+:2]),
                .core_st_write(core_st_write[2*p+:2]),
                .core_st_addr(core_st_addr[2*p*`CPO_ST_ADDR_W+:2*`CPO_ST_ADDR_W]),
                .core_st_wdata(core_st_wdata[2*p*`CPO_ST_DATA_W+:2*`CPO_ST_DATA_W]),
                .core_st_rvalid(core_st_rvalid[2*p+:2]),
                .core_st_rdata(core_st_rdata[2*p*`CPO_ST_DATA_W+:2*`CPO_ST_DATA_W]),
                .offline_req(offline_req[2*p+:2]),
                .offline_ack(offline_ack[2*p+:2]),
                .offline_deny(offline_deny[2*p+:2]),
                .irq_sync(irq_sync[2*p*`CPO_IRQ_W+:2*`CPO_IRQ_W]),
                .core_irq(core_irq_o[2*p*`CPO_IRQ_W+:2*`CPO_IRQ_W]),
                .m_axi_awid(m_axi_awid[p*`CPO_FID_W+:`CPO_FID_W]),
                .m_axi_awaddr(m_axi_awaddr[p*`CPO_ADDR_W+:`CPO_ADDR_W]),
                .m_axi_awlen(m_axi_awlen[p*`CPO_LEN_W+:`CPO_LEN_W]),
                .m_axi_awsize(m_axi_awsize[p*`CPO_SIZE_W+:`CPO_SIZE_W]),
                .m_axi_awburst(m_axi_awburst[p*`CPO_BURST_W+:`CPO_BURST_W]),
                .m_axi_awlock(m_axi_awlock[p]),
                .m_axi_awcache(m_axi_awcache[p*`CPO_CACHE_W+:`CPO_CACHE_W]),
                .m_axi_awprot(m_axi_awprot[p*`CPO_PROT_W+:`CPO_PROT_W]),
                .m_axi_awvalid(m_axi_awvalid[p]),
                .m_axi_awready(m_axi_awready[p]),
                .m_axi_wdata(m_axi_wdata[p*`CPO_DATA_W+:`CPO_DATA_W]),
                .m_axi_wstrb(m_axi_wstrb[p*`CPO_STRB_W+:`CPO_STRB_W]),
                .m_axi_wlast(m_axi_wlast[p]),
                .m_axi_wvalid(m_axi_wvalid[p]),
                .m_axi_wready(m_axi_wready[p]),
                .m_axi_bid(m_axi_bid[p*`CPO_FID_W+:`CPO_FID_W]),
                .m_axi_bresp(m_axi_bresp[p*`CPO_RESP_W+:`CPO_RESP_W]),
                .m_axi_bvalid(m_axi_bvalid[p]),
                .m_axi_bready(m_axi_bready[p]),
                .m_axi_arid(m_axi_arid[p*`CPO_FID_W+:`CPO_FID_W]),
                .m_axi_araddr(m_axi_araddr[p*`CPO_ADDR_W+:`CPO_ADDR_W]),
                .m_axi_arlen(m_axi_arlen[p*`CPO_LEN_W+:`CPO_LEN_W]),
                .m_axi_arsize(m_axi_arsize[p*`CPO_SIZE_W+:`CPO_SIZE_W]),
                .m_axi_arburst(m_axi_arburst[p*`CPO_BURST_W+:`CPO_BURST_W]),
                .m_axi_arlock(m_axi_arlock[p]),
                .m_axi_arcache(m_axi_arcache[p*`CPO_CACHE_W+:`CPO_CACHE_W]),
                .m_axi_arprot(m_axi_arprot[p*`CPO_PROT_W+:`CPO_PROT_W]),
                .m_axi_arvalid(m_axi_arvalid[p]),
                .m_axi_arready(m_axi_arready[p]),
                .m_axi_rid(m_axi_rid[p*`CPO_FID_W+:`CPO_FID_W]),
                .m_axi_rdata(m_axi_rdata[p*`CPO_DATA_W+:`CPO_DATA_W]),
                .m_axi_rresp(m_axi_rresp[p*`CPO_RESP_W+:`CPO_RESP_W]),
                .m_axi_rlast(m_axi_rlast[p]),
                .m_axi_rvalid(m_axi_rvalid[p]),
                .m_axi_rready(m_axi_rready[p]),
                .cfg_skew(cfg_skew[p*`CPO_SKEW_W+:`CPO_SKEW_W]),
                .cfg_interval(cfg_interval[p*`CPO_INTERVAL_W+:`CPO_INTERVAL_W]),
                .cfg_wmark(cfg_wmark[p*`CPO_WMARK_W+:`CPO_WMARK_W]),
                .cfg_retry_limit(cfg_retry_limit[p*`CPO_RETRY_W+:`CPO_RETRY_W]),
                .cfg_img_words(cfg_img_words[p*`CPO_IMG_W+:`CPO_IMG_W]),
                .cfg_tmo_log(cfg_tmo_log[p*4*`CPO_TMO_LOG_W+:4*`CPO_TMO_LOG_W]),
                .cfg_tmo_written(cfg_tmo_written[p*2*`CPO_TMO_LOG_W+:2*`CPO_TMO_LOG_W]),
                .cfg_idle_log(cfg_idle_log[p*`CPO_TMO_LOG_W+:`CPO_TMO_LOG_W]),
                .cfg_boot(cfg_boot[p*`CPO_BOOT_W+:`CPO_BOOT_W]),
                .cfg_pboot(cfg_pboot[p*`CPO_BOOT_W+:`CPO_BOOT_W]),
                .cfg_load(cfg_load[p]),
                .mode_req_valid(mode_req_valid[p]),
                .mode_req_mode(mode_req_mode[p*`CPO_MODE_W+:`CPO_MODE_W]),
                .mode_req_ready(mode_req_ready[p]),
                .fault_clear(fault_clear[p]),
                .clear_ready(clear_ready[p]),
                .st_mode(st_mode[p*`CPO_MODE_W+:`CPO_MODE_W]),
                .st_phase(st_phase[p*`CPO_PH_W+:`CPO_PH_W]),
                .st_queued(st_queued[p]),
                .st_queued_mode(st_queued_mode[p*`CPO_MODE_W+:`CPO_MODE_W]),
                .st_offline(st_offline[2*p+:2]),
                .ev_ckpt(ev_ckpt[p]),
                .ev_rollback(ev_rollback[p]),
                .ev_entry(ev_entry[p]),
                .ev_exit(ev_exit[p]),
                .ev_proterr(ev_proterr[p]),
                .ev_selftest(ev_selftest[p]),
                .ev_offline_deny(ev_offline_deny[2*p+:2]),
                .fault_event(fault_event[p]),
                .fault_cause(fault_cause[p*`CPO_CAUSE_W+:`CPO_CAUSE_W]),
                .fault_detail(fault_detail[p*32+:32]),
                .mismatch_event(mismatch_event[p]),
                .mismatch_lanes(mismatch_lanes[p*`CPO_LANES+:`CPO_LANES])
            );
        end
    endgenerate

endmodule
