// Chirripo-DCLS core pair

`include "cpo_defs.vh"

module cpo_pair #(
    parameter LINES = `CPO_LINES,
    parameter MAX_SKEW = `CPO_SKEW_MAX
) (
    input wire clk,
    input wire rst_n,

    // Core AXI4 slave ports, index 0 is the primary
    input wire [2*`CPO_ID_W-1:0] s_axi_awid,
    input wire [2*`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [2*`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [2*`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [2*`CPO_BURST_W-1:0] s_axi_awburst,
    input wire [2-1:0] s_axi_awlock,
    input wire [2*`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [2*`CPO_PROT_W-1:0] s_axi_awprot,
    input wire [2-1:0] s_axi_awvalid,
    output wire [2-1:0] s_axi_awready,
    input wire [2*`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [2*`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire [2-1:0] s_axi_wlast,
    input wire [2-1:0] s_axi_wvalid,
    output wire [2-1:0] s_axi_wready,
    output wire [2*`CPO_ID_W-1:0] s_axi_bid,
    output wire [2*`CPO_RESP_W-1:0] s_axi_bresp,
    output wire [2-1:0] s_axi_bvalid,
    input wire [2-1:0] s_axi_bready,
    input wire [2*`CPO_ID_W-1:0] s_axi_arid,
    input wire [2*`CPO_ADDR_W-1:0] s_axi_araddr,
    input wire [2*`CPO_LEN_W-1:0] s_axi_arlen,
    input wire [2*`CPO_SIZE_W-1:0] s_axi_arsize,
    input wire [2*`CPO_BURST_W-1:0] s_axi_arburst,
    input wire [2-1:0] s_axi_arlock,
    input wire [2*`CPO_CACHE_W-1:0] s_axi_arcache,
    input wire [2*`CPO_PROT_W-1:0] s_axi_arprot,
    input wire [2-1:0] s_axi_arvalid,
    output wire [2-1:0] s_axi_arready,
    output wire [2*`CPO_ID_W-1:0] s_axi_rid,
    output wire [2*`CPO_DATA_W-1:0] s_axi_rdata,
    output wire [2*`CPO_RESP_W-1:0] s_axi_rresp,
    output wire [2-1:0] s_axi_rlast,
    output wire [2-1:0] s_axi_rvalid,
    input wire [2-1:0] s_axi_rready,

    // Retire ports
    input wire [2*`CPO_RET_SLOTS-1:0] core_ret_valid,
    input wire [2*`CPO_RET_SLOTS*`CPO_RET_PC_W-1:0] core_ret_pc,
    input wire [2*`CPO_RET_SLOTS*`CPO_RET_INSN_W-1:0] core_ret_insn,
    input wire [2*`CPO_RET_SLOTS*`CPO_RET_RD_W-1:0] core_ret_rd,
    input wire [2*`CPO_RET_SLOTS-1:0] core_ret_wen,
    input wire [2*`CPO_RET_SLOTS*`CPO_RET_DATA_W-1:0] core_ret_wdata,

    // Drain and flush handshakes
    output wire [1:0] core_drain_req,
    input  wire [1:0] core_drain_ack,
    output wire [1:0] core_flush_req,
    input  wire [1:0] core_flush_ack,

    // State ports
    output wire [1:0] core_st_valid,
    input wire [1:0] core_st_ready,
    output wire [1:0] core_st_write,
    output wire [2*`CPO_ST_ADDR_W-1:0] core_st_addr,
    output wire [2*`CPO_ST_DATA_W-1:0] core_st_wdata,
    input wire [1:0] core_st_rvalid,
    input wire [2*`CPO_ST_DATA_W-1:0] core_st_rdata,

    // Offline handshakes
    input  wire [1:0] offline_req,
    output wire [1:0] offline_ack,
    output wire [1:0] offline_deny,

    // Synchronized interrupt levels and the levels delivered
    input  wire [2*`CPO_IRQ_W-1:0] irq_sync,
    output wire [2*`CPO_IRQ_W-1:0] core_irq,

    // Fabric AXI4 master port
    output wire [`CPO_FID_W-1:0] m_axi_awid,
    output wire [`CPO_ADDR_W-1:0] m_axi_awaddr,
    output wire [`CPO_LEN_W-1:0] m_axi_awlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_awsize,
    output wire [`CPO_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_awcache,
    output wire [`CPO_PROT_W-1:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`CPO_DATA_W-1:0] m_axi_wdata,
    output wire [`CPO_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`CPO_FID_W-1:0] m_axi_bid,
    input wire [`CPO_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`CPO_FID_W-1:0] m_axi_arid,
    output wire [`CPO_ADDR_W-1:0] m_axi_araddr,
    output wire [`CPO_LEN_W-1:0] m_axi_arlen,
    output wire [`CPO_SIZE_W-1:0] m_axi_arsize,
    output wire [`CPO_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [`CPO_CACHE_W-1:0] m_axi_arcache,
    output wire [`CPO_PROT_W-1:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`CPO_FID_W-1:0] m_axi_rid,
    input wire [`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [`CPO_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // Active settings
    input wire [`CPO_SKEW_W-1:0] cfg_skew,
    input wire [`CPO_INTERVAL_W-1:0] cfg_interval,
    input wire [`CPO_WMARK_W-1:0] cfg_wmark,
    input wire [`CPO_RETRY_W-1:0] cfg_retry_limit,
    input wire [`CPO_IMG_W-1:0] cfg_img_words,
    input wire [4*`CPO_TMO_LOG_W-1:0] cfg_tmo_log,
    input wire [2*`CPO_TMO_LOG_W-1:0] cfg_tmo_written,
    input wire [`CPO_TMO_LOG_W-1:0] cfg_idle_log,
    input wire [`CPO_BOOT_W-1:0] cfg_boot,
    input wire [`CPO_BOOT_W-1:0] cfg_pboot,
    output wire cfg_load,

    // Mode requests and fault clear
    input wire mode_req_valid,
    input wire [`CPO_MODE_W-1:0] mode_req_mode,
    output wire mode_req_ready,
    input wire fault_clear,
    output wire clear_ready,

    // Status
    output wire [`CPO_MODE_W-1:0] st_mode,
    output wire [`CPO_PH_W-1:0] st_phase,
    output wire st_queued,
    output wire [`CPO_MODE_W-1:0] st_queued_mode,
    output wire [1:0] st_offline,

    // Events and fault records
    output wire ev_ckpt,
    output wire ev_rollback,
    output wire ev_entry,
    output wire ev_exit,
    output wire ev_proterr,
    output wire ev_selftest,
    output wire [1:0] ev_offline_deny,
    output wire fault_event,
    output wire [`CPO_CAUSE_W-1:0] fault_cause,
    output wire [31:0] fault_detail,
    output wire mismatch_event,
    output wire [`CPO_LANES-1:0] mismatch_lanes
);

    // Sequencer controls
    wire drain_req_p;
    wire drain_req_c;
    wire flush_req_p;
    wire flush_req_c;
    wire lock_active;
    wire rep_record;
    wire chk_direct;
    wire chk_cut;
    wire irq_freeze;
    wire cmp_enable;
    wire gate_discard;
    wire chk_outstanding;
    wire [1:0] offline_isolate;

    // Delayed primary outputs and checker outputs
    wire pri_awvalid;
    wire [`CPO_AXI_A_W-1:0] pri_aw;
    wire pri_wvalid;
    wire [`CPO_AXI_WD_W-1:0] pri_w;
    wire pri_arvalid;
    wire [`CPO_AXI_A_W-1:0] pri_ar;
    wire pri_bready;
    wire pri_rready;
    wire pri_drain_ack;
    wire pri_flush_ack;
    wire pri_ret_valid;
    wire [`CPO_SIG_W-1:0] pri_ret_sig;
    wire chk_awvalid;
    wire [`CPO_AXI_A_W-1:0] chk_aw;
    wire chk_wvalid;
    wire [`CPO_AXI_WD_W-1:0] chk_w;
    wire chk_arvalid;
    wire [`CPO_AXI_A_W-1:0] chk_ar;
    wire chk_bready;
    wire chk_rready;
    wire chk_drain_ack;
    wire chk_flush_ack;
    wire chk_ret_valid;
    wire [`CPO_SIG_W-1:0] chk_ret_sig;

    // Comparator results
    wire cmp_mismatch;
    wire [`CPO_LANES-1:0] cmp_lanes;
    wire cmp_selftest_fail;
    wire cmp_selftest_event;

    // State transfers
    wire align_start;
    wire [1:0] align_op;
    wire align_done;
    wire align_fail;
    wire [`CPO_IMG_W-1:0] align_fail_word;
    wire boot_take;
    wire img_we;
    wire [`CPO_IMG_W-1:0] img_addr;
    wire [`CPO_ST_DATA_W-1:0] img_wdata;
    wire [1:0] ck_st_valid;
    wire [1:0] ck_st_ready;
    wire [1:0] ck_st_write;
    wire [2*`CPO_ST_ADDR_W-1:0] ck_st_addr;
    wire [2*`CPO_ST_DATA_W-1:0] ck_st_wdata;
    wire [1:0] ck_st_rvalid;
    wire [2*`CPO_ST_DATA_W-1:0] ck_st_rdata;

    // Checkpoints
    wire ckpt_req;
    wire ckpt_start;
    wire ckpt_done;
    wire ckpt_match;
    wire [`CPO_IMG_W-1:0] ckpt_fail_word;
    wire ckpt_restore;
    wire ckpt_restore_done;
    wire rb_start;
    wire ckpt_abort;
    wire restore_busy;
    wire retry_exceeded;
    wire epoch_commit;

    // Gate and log status
    wire gate_ckpt_req;
    wire gate_open_busy;
    wire gate_empty;
    wire gate_write_error;
    wire gate_prot_error;
    wire log_ckpt_req;
    wire log_room;
    wire log_replaying;
    wire log_fault;
    wire [`CPO_CAUSE_W-1:0] log_fault_cause;

    // Replicator to mux
    wire [2*`CPO_ID_W-1:0] rep_axi_awid;
    wire [2*`CPO_ADDR_W-1:0] rep_axi_awaddr;
    wire [2*`CPO_LEN_W-1:0] rep_axi_awlen;
    wire [2*`CPO_SIZE_W-1:0] rep_axi_awsize;
    wire [2*`CPO_BURST_W-1:0] rep_axi_awburst;
    wire [2-1:0] rep_axi_awlock;
    wire [2*`CPO_CACHE_W-1:0] rep_axi_awcache;
    wire [2*`CPO_PROT_W-1:0] rep_axi_awprot;
    wire [2-1:0] rep_axi_awvalid;
    wire [2-1:0] rep_axi_awready;
    wire [2*`CPO_DATA_W-1:0] rep_axi_wdata;
    wire [2*`CPO_STRB_W-1:0] rep_axi_wstrb;
    wire [2-1:0] rep_axi_wlast;
    wire [2-1:0] rep_axi_wvalid;
    wire [2-1:0] rep_axi_wready;
    wire [2*`CPO_ID_W-1:0] rep_axi_bid;
    wire [2*`CPO_RESP_W-1:0] rep_axi_bresp;
    wire [2-1:0] rep_axi_bvalid;
    wire [2-1:0] rep_axi_bready;
    wire [2*`CPO_ID_W-1:0] rep_axi_arid;
    wire [2*`CPO_ADDR_W-1:0] rep_axi_araddr;
    wire [2*`CPO_LEN_W-1:0] rep_axi_arlen;
    wire [2*`CPO_SIZE_W-1:0] rep_axi_arsize;
    wire [2*`CPO_BURST_W-1:0] rep_axi_arburst;
    wire [2-1:0] rep_axi_arlock;
    wire [2*`CPO_CACHE_W-1:0] rep_axi_arcache;
    wire [2*`CPO_PROT_W-1:0] rep_axi_arprot;
    wire [2-1:0] rep_axi_arvalid;
    wire [2-1:0] rep_axi_arready;
    wire [2*`CPO_ID_W-1:0] rep_axi_rid;
    wire [2*`CPO_DATA_W-1:0] rep_axi_rdata;
    wire [2*`CPO_RESP_W-1:0] rep_axi_rresp;
    wire [2-1:0] rep_axi_rlast;
    wire [2-1:0] rep_axi_rvalid;
    wire [2-1:0] rep_axi_rready;

    // Mux to gate
    wire [`CPO_FID_W-1:0] mux_axi_awid;
    wire [`CPO_ADDR_W-1:0] mux_axi_awaddr;
    wire [`CPO_LEN_W-1:0] mux_axi_awlen;
    wire [`CPO_SIZE_W-1:0] mux_axi_awsize;
    wire [`CPO_BURST_W-1:0] mux_axi_awburst;
    wire mux_axi_awlock;
    wire [`CPO_CACHE_W-1:0] mux_axi_awcache;
    wire [`CPO_PROT_W-1:0] mux_axi_awprot;
    wire mux_axi_awvalid;
    wire mux_axi_awready;
    wire [`CPO_DATA_W-1:0] mux_axi_wdata;
    wire [`CPO_STRB_W-1:0] mux_axi_wstrb;
    wire mux_axi_wlast;
    wire mux_axi_wvalid;
    wire mux_axi_wready;
    wire [`CPO_FID_W-1:0] mux_axi_bid;
    wire [`CPO_RESP_W-1:0] mux_axi_bresp;
    wire mux_axi_bvalid;
    wire mux_axi_bready;
    wire [`CPO_FID_W-1:0] mux_axi_arid;
    wire [`CPO_ADDR_W-1:0] mux_axi_araddr;
    wire [`CPO_LEN_W-1:0] mux_axi_arlen;
    wire [`CPO_SIZE_W-1:0] mux_axi_arsize;
    wire [`CPO_BURST_W-1:0] mux_axi_arburst;
    wire mux_axi_arlock;
    wire [`CPO_CACHE_W-1:0] mux_axi_arcache;
    wire [`CPO_PROT_W-1:0] mux_axi_arprot;
    wire mux_axi_arvalid;
    wire mux_axi_arready;
    wire [`CPO_FID_W-1:0] mux_axi_rid;
    wire [`CPO_DATA_W-1:0] mux_axi_rdata;
    wire [`CPO_RESP_W-1:0] mux_axi_rresp;
    wire mux_axi_rlast;
    wire mux_axi_rvalid;
    wire mux_axi_rready;

    // Gate to log
    wire [`CPO_FID_W-1:0] gate_axi_awid;
    wire [`CPO_ADDR_W-1:0] gate_axi_awaddr;
    wire [`CPO_LEN_W-1:0] gate_axi_awlen;
    wire [`CPO_SIZE_W-1:0] gate_axi_awsize;
    wire [`CPO_BURST_W-1:0] gate_axi_awburst;
    wire gate_axi_awlock;
    wire [`CPO_CACHE_W-1:0] gate_axi_awcache;
    wire [`CPO_PROT_W-1:0] gate_axi_awprot;
    wire gate_axi_awvalid;
    wire gate_axi_awready;
    wire [`CPO_DATA_W-1:0] gate_axi_wdata;
    wire [`CPO_STRB_W-1:0] gate_axi_wstrb;
    wire gate_axi_wlast;
    wire gate_axi_wvalid;
    wire gate_axi_wready;
    wire [`CPO_FID_W-1:0] gate_axi_bid;
    wire [`CPO_RESP_W-1:0] gate_axi_bresp;
    wire gate_axi_bvalid;
    wire gate_axi_bready;
    wire [`CPO_FID_W-1:0] gate_axi_arid;
    wire [`CPO_ADDR_W-1:0] gate_axi_araddr;
    wire [`CPO_LEN_W-1:0] gate_axi_arlen;
    wire [`CPO_SIZE_W-1:0] gate_axi_arsize;
    wire [`CPO_BURST_W-1:0] gate_axi_arburst;
    wire gate_axi_arlock;
    wire [`CPO_CACHE_W-1:0] gate_axi_arcache;
    wire [`CPO_PROT_W-1:0] gate_axi_arprot;
    wire gate_axi_arvalid;
    wire gate_axi_arready;
    wire [`CPO_FID_W-1:0] gate_axi_rid;
    wire [`CPO_DATA_W-1:0] gate_axi_rdata;
    wire [`CPO_RESP_W-1:0] gate_axi_rresp;
    wire gate_axi_rlast;
    wire gate_axi_rvalid;
    wire gate_axi_rready;

    assign mismatch_event = cmp_mismatch;
    assign mismatch_lanes = cmp_lanes;
    assign ev_proterr = gate_prot_error;
    assign ev_selftest = cmp_selftest_event;

    // Phase sequencer
    cpo_seq u_seq (
        .clk(clk),
        .rst_n(rst_n),
        .mode_req_valid(mode_req_valid),
        .mode_req_mode(mode_req_mode),
        .mode_req_ready(mode_req_ready),
        .fault_clear(fault_clear),
        .clear_ready(clear_ready),
        .cfg_tmo_log(cfg_tmo_log),
        .cfg_tmo_written(cfg_tmo_written),
        .cfg_load(cfg_load),
        .core_drain_ack(core_drain_ack),
        .core_flush_ack(core_flush_ack),
        .offline_req(offline_req),
        .offline_ack(offline_ack),
        .offline_deny(offline_deny),
        .offline_isolate(offline_isolate),
        .drain_req_p(drain_req_p),
        .drain_req_c(drain_req_c),
        .flush_req_p(flush_req_p),
        .flush_req_c(flush_req_c),
        .lock_active(lock_active),
        .rep_record(rep_record),
        .chk_direct(chk_direct),
        .chk_cut(chk_cut),
        .irq_freeze(irq_freeze),
        .cmp_enable(cmp_enable),
        .gate_discard(gate_discard),
        .chk_outstanding(chk_outstanding),
        .cmp_mismatch(cmp_mismatch),
        .cmp_selftest_fail(cmp_selftest_fail),
        .align_start(align_start),
        .align_op(align_op),
        .align_done(align_done),
        .align_fail(align_fail),
        .align_fail_word(align_fail_word),
        .boot_take(boot_take),
        .ckpt_req(ckpt_req),
        .ckpt_start(ckpt_start),
        .ckpt_done(ckpt_done),
        .ckpt_match(ckpt_match),
        .ckpt_fail_word(ckpt_fail_word),
        .ckpt_restore(ckpt_restore),
        .ckpt_restore_done(ckpt_restore_done),
        .rb_start(rb_start),
        .ckpt_abort(ckpt_abort),
        .retry_exceeded(retry_exceeded),
        .restore_busy(restore_busy),
        .gate_empty(gate_empty),
        .gate_write_error(gate_write_error),
        .log_fault(log_fault),
        .log_fault_cause(log_fault_cause),
        .log_replaying(log_replaying),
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
        .fault_event(fault_event),
        .fault_cause(fault_cause),
        .fault_detail(fault_detail)
    );

    // Replication, delay lines and checker sink
    cpo_rep #(
        .MAX_SKEW(MAX_SKEW)
    ) u_rep (
        .clk(clk),
        .rst_n(rst_n),
        .s_axi_awid(s_axi_awid),
        .s_axi_awaddr(s_axi_awaddr),
        .s_axi_awlen(s_axi_awlen),
        .s_axi_awsize(s_axi_awsize),
        .s_axi_awburst(s_axi_awburst),
        .s_axi_awlock(s_axi_awlock),
        .s_axi_awcache(s_axi_awcache),
        .s_axi_awprot(s_axi_awprot),
        .s_axi_awvalid(s_axi_awvalid),
        .s_axi_awready(s_axi_awready),
        .s_axi_wdata(s_axi_wdata),
        .s_axi_wstrb(s_axi_wstrb),
        .s_axi_wlast(s_axi_wlast),
        .s_axi_wvalid(s_axi_wvalid),
        .s_axi_wready(s_axi_wready),
        .s_axi_bid(s_axi_bid),
        .s_axi_bresp(s_axi_bresp),
        .s_axi_bvalid(s_axi_bvalid),
        .s_axi_bready(s_axi_bready),
        .s_axi_arid(s_axi_arid),
        .s_axi_araddr(s_axi_araddr),
        .s_axi_arlen(s_axi_arlen),
        .s_axi_arsize(s_axi_arsize),
        .s_axi_arburst(s_axi_arburst),
        .s_axi_arlock(s_axi_arlock),
        .s_axi_arcache(s_axi_arcache),
        .s_axi_arprot(s_axi_arprot),
        .s_axi_arvalid(s_axi_arvalid),
        .s_axi_arready(s_axi_arready),
        .s_axi_rid(s_axi_rid),
        .s_axi_rdata(s_axi_rdata),
        .s_axi_rresp(s_axi_rresp),
        .s_axi_rlast(s_axi_rlast),
        .s_axi_rvalid(s_axi_rvalid),
        .s_axi_rready(s_axi_rready),
        .m_axi_awid(rep_axi_awid),
        .m_axi_awaddr(rep_axi_awaddr),
        .m_axi_awlen(rep_axi_awlen),
        .m_axi_awsize(rep_axi_awsize),
        .m_axi_awburst(rep_axi_awburst),
        .m_axi_awlock(rep_axi_awlock),
        .m_axi_awcache(rep_axi_awcache),
        .m_axi_awprot(rep_axi_awprot),
        .m_axi_awvalid(rep_axi_awvalid),
        .m_axi_awready(rep_axi_awready),
        .m_axi_wdata(rep_axi_wdata),
        .m_axi_wstrb(rep_axi_wstrb),
        .m_axi_wlast(rep_axi_wlast),
        .m_axi_wvalid(rep_axi_wvalid),
        .m_axi_wready(rep_axi_wready),
        .m_axi_bid(rep_axi_bid),
        .m_axi_bresp(rep_axi_bresp),
        .m_axi_bvalid(rep_axi_bvalid),
        .m_axi_bready(rep_axi_bready),
        .m_axi_arid(rep_axi_arid),
        .m_axi_araddr(rep_axi_araddr),
        .m_axi_arlen(rep_axi_arlen),
        .m_axi_arsize(rep_axi_arsize),
        .m_axi_arburst(rep_axi_arburst),
        .m_axi_arlock(rep_axi_arlock),
        .m_axi_arcache(rep_axi_arcache),
        .m_axi_arprot(rep_axi_arprot),
        .m_axi_arvalid(rep_axi_arvalid),
        .m_axi_arready(rep_axi_arready),
        .m_axi_rid(rep_axi_rid),
        .m_axi_rdata(rep_axi_rdata),
        .m_axi_rresp(rep_axi_rresp),
        .m_axi_rlast(rep_axi_rlast),
        .m_axi_rvalid(rep_axi_rvalid),
        .m_axi_rready(rep_axi_rready),
        .core_ret_valid(core_ret_valid),
        .core_ret_pc(core_ret_pc),
        .core_ret_insn(core_ret_insn),
        .core_ret_rd(core_ret_rd),
        .core_ret_wen(core_ret_wen),
        .core_ret_wdata(core_ret_wdata),
        .core_drain_req(core_drain_req),
        .core_drain_ack(core_drain_ack),
        .core_flush_req(core_flush_req),
        .core_flush_ack(core_flush_ack),
        .irq_sync(irq_sync),
        .core_irq(core_irq),
        .cfg_skew(cfg_skew),
        .lock_active(lock_active),
        .rep_record(rep_record),
        .chk_direct(chk_direct),
        .chk_cut(chk_cut),
        .irq_freeze(irq_freeze),
        .drain_req_p(drain_req_p),
        .drain_req_c(drain_req_c),
        .flush_req_p(flush_req_p),
        .flush_req_c(flush_req_c),
        .offline_isolate(offline_isolate),
        .chk_outstanding(chk_outstanding),
        .pri_awvalid(pri_awvalid),
        .pri_aw(pri_aw),
        .pri_wvalid(pri_wvalid),
        .pri_w(pri_w),
        .pri_arvalid(pri_arvalid),
        .pri_ar(pri_ar),
        .pri_bready(pri_bready),
        .pri_rready(pri_rready),
        .pri_drain_ack(pri_drain_ack),
        .pri_flush_ack(pri_flush_ack),
        .pri_ret_valid(pri_ret_valid),
        .pri_ret_sig(pri_ret_sig),
        .chk_awvalid(chk_awvalid),
        .chk_aw(chk_aw),
        .chk_wvalid(chk_wvalid),
        .chk_w(chk_w),
        .chk_arvalid(chk_arvalid),
        .chk_ar(chk_ar),
        .chk_bready(chk_bready),
        .chk_rready(chk_rready),
        .chk_drain_ack(chk_drain_ack),
        .chk_flush_ack(chk_flush_ack),
        .chk_ret_valid(chk_ret_valid),
        .chk_ret_sig(chk_ret_sig)
    );

    // Lockstep comparator
    cpo_cmp u_cmp (
        .clk(clk),
        .rst_n(rst_n),
        .cmp_arm(cmp_enable),
        .cfg_skew(cfg_skew),
        .pri_awvalid(pri_awvalid),
        .pri_aw(pri_aw),
        .pri_wvalid(pri_wvalid),
        .pri_w(pri_w),
        .pri_arvalid(pri_arvalid),
        .pri_ar(pri_ar),
        .pri_bready(pri_bready),
        .pri_rready(pri_rready),
        .pri_drain_ack(pri_drain_ack),
        .pri_flush_ack(pri_flush_ack),
        .pri_ret_valid(pri_ret_valid),
        .pri_ret_sig(pri_ret_sig),
        .chk_awvalid(chk_awvalid),
        .chk_aw(chk_aw),
        .chk_wvalid(chk_wvalid),
        .chk_w(chk_w),
        .chk_arvalid(chk_arvalid),
        .chk_ar(chk_ar),
        .chk_bready(chk_bready),
        .chk_rready(chk_rready),
        .chk_drain_ack(chk_drain_ack),
        .chk_flush_ack(chk_flush_ack),
        .chk_ret_valid(chk_ret_valid),
        .chk_ret_sig(chk_ret_sig),
        .cmp_mismatch(cmp_mismatch),
        .cmp_lanes(cmp_lanes),
        .cmp_selftest_fail(cmp_selftest_fail),
        .cmp_selftest_event(cmp_selftest_event)
    );

    // Entry and exit state transfers
    cpo_align u_align (
        .clk(clk),
        .rst_n(rst_n),
        .align_start(align_start),
        .align_op(align_op),
        .align_done(align_done),
        .align_fail(align_fail),
        .align_fail_word(align_fail_word),
        .cfg_img_words(cfg_img_words),
        .cfg_retry_limit(cfg_retry_limit),
        .cfg_boot(cfg_boot),
        .cfg_pboot(cfg_pboot),
        .boot_take(boot_take),
        .ck_st_valid(ck_st_valid),
        .ck_st_ready(ck_st_ready),
        .ck_st_write(ck_st_write),
        .ck_st_addr(ck_st_addr),
        .ck_st_wdata(ck_st_wdata),
        .ck_st_rvalid(ck_st_rvalid),
        .ck_st_rdata(ck_st_rdata),
        .core_st_valid(core_st_valid),
        .core_st_ready(core_st_ready),
        .core_st_write(core_st_write),
        .core_st_addr(core_st_addr),
        .core_st_wdata(core_st_wdata),
        .core_st_rvalid(core_st_rvalid),
        .core_st_rdata(core_st_rdata),
        .img_we(img_we),
        .img_addr(img_addr),
        .img_wdata(img_wdata)
    );

    // Checkpoint, image and restore
    cpo_ckpt u_ckpt (
        .clk(clk),
        .rst_n(rst_n),
        .lock_active(lock_active),
        .pri_ret_valid(core_ret_valid[`CPO_RET_SLOTS-1:0]),
        .cfg_interval(cfg_interval),
        .cfg_idle_log(cfg_idle_log),
        .cfg_img_words(cfg_img_words),
        .cfg_retry_limit(cfg_retry_limit),
        .gate_ckpt_req(gate_ckpt_req),
        .gate_open_busy(gate_open_busy),
        .log_ckpt_req(log_ckpt_req),
        .log_replaying(log_replaying),
        .ckpt_req(ckpt_req),
        .ckpt_start(ckpt_start),
        .ckpt_done(ckpt_done),
        .ckpt_match(ckpt_match),
        .ckpt_fail_word(ckpt_fail_word),
        .epoch_commit(epoch_commit),
        .ckpt_restore(ckpt_restore),
        .ckpt_restore_done(ckpt_restore_done),
        .rb_start(rb_start),
        .ckpt_abort(ckpt_abort),
        .retry_exceeded(retry_exceeded),
        .restore_busy(restore_busy),
        .img_we(img_we),
        .img_addr(img_addr),
        .img_wdata(img_wdata),
        .ck_st_valid(ck_st_valid),
        .ck_st_ready(ck_st_ready),
        .ck_st_write(ck_st_write),
        .ck_st_addr(ck_st_addr),
        .ck_st_wdata(ck_st_wdata),
        .ck_st_rvalid(ck_st_rvalid),
        .ck_st_rdata(ck_st_rdata)
    );

    // Core port mux
    cpo_axi_mux u_mux (
        .clk(clk),
        .rst_n(rst_n),
        .lock_active(lock_active),
        .s_axi_awid(rep_axi_awid),
        .s_axi_awaddr(rep_axi_awaddr),
        .s_axi_awlen(rep_axi_awlen),
        .s_axi_awsize(rep_axi_awsize),
        .s_axi_awburst(rep_axi_awburst),
        .s_axi_awlock(rep_axi_awlock),
        .s_axi_awcache(rep_axi_awcache),
        .s_axi_awprot(rep_axi_awprot),
        .s_axi_awvalid(rep_axi_awvalid),
        .s_axi_awready(rep_axi_awready),
        .s_axi_wdata(rep_axi_wdata),
        .s_axi_wstrb(rep_axi_wstrb),
        .s_axi_wlast(rep_axi_wlast),
        .s_axi_wvalid(rep_axi_wvalid),
        .s_axi_wready(rep_axi_wready),
        .s_axi_bid(rep_axi_bid),
        .s_axi_bresp(rep_axi_bresp),
        .s_axi_bvalid(rep_axi_bvalid),
        .s_axi_bready(rep_axi_bready),
        .s_axi_arid(rep_axi_arid),
        .s_axi_araddr(rep_axi_araddr),
        .s_axi_arlen(rep_axi_arlen),
        .s_axi_arsize(rep_axi_arsize),
        .s_axi_arburst(rep_axi_arburst),
        .s_axi_arlock(rep_axi_arlock),
        .s_axi_arcache(rep_axi_arcache),
        .s_axi_arprot(rep_axi_arprot),
        .s_axi_arvalid(rep_axi_arvalid),
        .s_axi_arready(rep_axi_arready),
        .s_axi_rid(rep_axi_rid),
        .s_axi_rdata(rep_axi_rdata),
        .s_axi_rresp(rep_axi_rresp),
        .s_axi_rlast(rep_axi_rlast),
        .s_axi_rvalid(rep_axi_rvalid),
        .s_axi_rready(rep_axi_rready),
        .m_axi_awid(mux_axi_awid),
        .m_axi_awaddr(mux_axi_awaddr),
        .m_axi_awlen(mux_axi_awlen),
        .m_axi_awsize(mux_axi_awsize),
        .m_axi_awburst(mux_axi_awburst),
        .m_axi_awlock(mux_axi_awlock),
        .m_axi_awcache(mux_axi_awcache),
        .m_axi_awprot(mux_axi_awprot),
        .m_axi_awvalid(mux_axi_awvalid),
        .m_axi_awready(mux_axi_awready),
        .m_axi_wdata(mux_axi_wdata),
        .m_axi_wstrb(mux_axi_wstrb),
        .m_axi_wlast(mux_axi_wlast),
        .m_axi_wvalid(mux_axi_wvalid),
        .m_axi_wready(mux_axi_wready),
        .m_axi_bid(mux_axi_bid),
        .m_axi_bresp(mux_axi_bresp),
        .m_axi_bvalid(mux_axi_bvalid),
        .m_axi_bready(mux_axi_bready),
        .m_axi_arid(mux_axi_arid),
        .m_axi_araddr(mux_axi_araddr),
        .m_axi_arlen(mux_axi_arlen),
        .m_axi_arsize(mux_axi_arsize),
        .m_axi_arburst(mux_axi_arburst),
        .m_axi_arlock(mux_axi_arlock),
        .m_axi_arcache(mux_axi_arcache),
        .m_axi_arprot(mux_axi_arprot),
        .m_axi_arvalid(mux_axi_arvalid),
        .m_axi_arready(mux_axi_arready),
        .m_axi_rid(mux_axi_rid),
        .m_axi_rdata(mux_axi_rdata),
        .m_axi_rresp(mux_axi_rresp),
        .m_axi_rlast(mux_axi_rlast),
        .m_axi_rvalid(mux_axi_rvalid),
        .m_axi_rready(mux_axi_rready)
    );

    // Gated write buffer
    cpo_gate #(
        .LINES(LINES)
    ) u_gate (
        .clk(clk),
        .rst_n(rst_n),
        .s_axi_awid(mux_axi_awid),
        .s_axi_awaddr(mux_axi_awaddr),
        .s_axi_awlen(mux_axi_awlen),
        .s_axi_awsize(mux_axi_awsize),
        .s_axi_awburst(mux_axi_awburst),
        .s_axi_awlock(mux_axi_awlock),
        .s_axi_awcache(mux_axi_awcache),
        .s_axi_awprot(mux_axi_awprot),
        .s_axi_awvalid(mux_axi_awvalid),
        .s_axi_awready(mux_axi_awready),
        .s_axi_wdata(mux_axi_wdata),
        .s_axi_wstrb(mux_axi_wstrb),
        .s_axi_wlast(mux_axi_wlast),
        .s_axi_wvalid(mux_axi_wvalid),
        .s_axi_wready(mux_axi_wready),
        .s_axi_bid(mux_axi_bid),
        .s_axi_bresp(mux_axi_bresp),
        .s_axi_bvalid(mux_axi_bvalid),
        .s_axi_bready(mux_axi_bready),
        .s_axi_arid(mux_axi_arid),
        .s_axi_araddr(mux_axi_araddr),
        .s_axi_arlen(mux_axi_arlen),
        .s_axi_arsize(mux_axi_arsize),
        .s_axi_arburst(mux_axi_arburst),
        .s_axi_arlock(mux_axi_arlock),
        .s_axi_arcache(mux_axi_arcache),
        .s_axi_arprot(mux_axi_arprot),
        .s_axi_arvalid(mux_axi_arvalid),
        .s_axi_arready(mux_axi_arready),
        .s_axi_rid(mux_axi_rid),
        .s_axi_rdata(mux_axi_rdata),
        .s_axi_rresp(mux_axi_rresp),
        .s_axi_rlast(mux_axi_rlast),
        .s_axi_rvalid(mux_axi_rvalid),
        .s_axi_rready(mux_axi_rready),
        .m_axi_awid(gate_axi_awid),
        .m_axi_awaddr(gate_axi_awaddr),
        .m_axi_awlen(gate_axi_awlen),
        .m_axi_awsize(gate_axi_awsize),
        .m_axi_awburst(gate_axi_awburst),
        .m_axi_awlock(gate_axi_awlock),
        .m_axi_awcache(gate_axi_awcache),
        .m_axi_awprot(gate_axi_awprot),
        .m_axi_awvalid(gate_axi_awvalid),
        .m_axi_awready(gate_axi_awready),
        .m_axi_wdata(gate_axi_wdata),
        .m_axi_wstrb(gate_axi_wstrb),
        .m_axi_wlast(gate_axi_wlast),
        .m_axi_wvalid(gate_axi_wvalid),
        .m_axi_wready(gate_axi_wready),
        .m_axi_bid(gate_axi_bid),
        .m_axi_bresp(gate_axi_bresp),
        .m_axi_bvalid(gate_axi_bvalid),
        .m_axi_bready(gate_axi_bready),
        .m_axi_arid(gate_axi_arid),
        .m_axi_araddr(gate_axi_araddr),
        .m_axi_arlen(gate_axi_arlen),
        .m_axi_arsize(gate_axi_arsize),
        .m_axi_arburst(gate_axi_arburst),
        .m_axi_arlock(gate_axi_arlock),
        .m_axi_arcache(gate_axi_arcache),
        .m_axi_arprot(gate_axi_arprot),
        .m_axi_arvalid(gate_axi_arvalid),
        .m_axi_arready(gate_axi_arready),
        .m_axi_rid(gate_axi_rid),
        .m_axi_rdata(gate_axi_rdata),
        .m_axi_rresp(gate_axi_rresp),
        .m_axi_rlast(gate_axi_rlast),
        .m_axi_rvalid(gate_axi_rvalid),
        .m_axi_rready(gate_axi_rready),
        .lock_active(lock_active),
        .gate_discard(gate_discard),
        .epoch_commit(epoch_commit),
        .cfg_load(cfg_load),
        .cfg_wmark(cfg_wmark),
        .cfg_skew(cfg_skew),
        .log_room(log_room),
        .gate_ckpt_req(gate_ckpt_req),
        .gate_open_busy(gate_open_busy),
        .gate_empty(gate_empty),
        .gate_write_error(gate_write_error),
        .gate_prot_error(gate_prot_error)
    );

    // Device-read log
    cpo_log u_log (
        .clk(clk),
        .rst_n(rst_n),
        .pri_ret_valid(core_ret_valid[`CPO_RET_SLOTS-1:0]),
        .s_axi_awid(gate_axi_awid),
        .s_axi_awaddr(gate_axi_awaddr),
        .s_axi_awlen(gate_axi_awlen),
        .s_axi_awsize(gate_axi_awsize),
        .s_axi_awburst(gate_axi_awburst),
        .s_axi_awlock(gate_axi_awlock),
        .s_axi_awcache(gate_axi_awcache),
        .s_axi_awprot(gate_axi_awprot),
        .s_axi_awvalid(gate_axi_awvalid),
        .s_axi_awready(gate_axi_awready),
        .s_axi_wdata(gate_axi_wdata),
        .s_axi_wstrb(gate_axi_wstrb),
        .s_axi_wlast(gate_axi_wlast),
        .s_axi_wvalid(gate_axi_wvalid),
        .s_axi_wready(gate_axi_wready),
        .s_axi_bid(gate_axi_bid),
        .s_axi_bresp(gate_axi_bresp),
        .s_axi_bvalid(gate_axi_bvalid),
        .s_axi_bready(gate_axi_bready),
        .s_axi_arid(gate_axi_arid),
        .s_axi_araddr(gate_axi_araddr),
        .s_axi_arlen(gate_axi_arlen),
        .s_axi_arsize(gate_axi_arsize),
        .s_axi_arburst(gate_axi_arburst),
        .s_axi_arlock(gate_axi_arlock),
        .s_axi_arcache(gate_axi_arcache),
        .s_axi_arprot(gate_axi_arprot),
        .s_axi_arvalid(gate_axi_arvalid),
        .s_axi_arready(gate_axi_arready),
        .s_axi_rid(gate_axi_rid),
        .s_axi_rdata(gate_axi_rdata),
        .s_axi_rresp(gate_axi_rresp),
        .s_axi_rlast(gate_axi_rlast),
        .s_axi_rvalid(gate_axi_rvalid),
        .s_axi_rready(gate_axi_rready),
        .m_axi_awid(m_axi_awid),
        .m_axi_awaddr(m_axi_awaddr),
        .m_axi_awlen(m_axi_awlen),
        .m_axi_awsize(m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awlock(m_axi_awlock),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot(m_axi_awprot),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata(m_axi_wdata),
        .m_axi_wstrb(m_axi_wstrb),
        .m_axi_wlast(m_axi_wlast),
        .m_axi_wvalid(m_axi_wvalid),
        .m_axi_wready(m_axi_wready),
        .m_axi_bid(m_axi_bid),
        .m_axi_bresp(m_axi_bresp),
        .m_axi_bvalid(m_axi_bvalid),
        .m_axi_bready(m_axi_bready),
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
        .m_axi_rready(m_axi_rready),
        .lock_active(lock_active),
        .gate_discard(gate_discard),
        .epoch_commit(epoch_commit),
        .log_room(log_room),
        .log_ckpt_req(log_ckpt_req),
        .log_replaying(log_replaying),
        .log_fault(log_fault),
        .log_fault_cause(log_fault_cause)
    );

endmodule
