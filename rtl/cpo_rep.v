// Pair replication unit

`include "cpo_defs.vh"

module cpo_rep #(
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

    // Mux-side AXI4 master ports
    output wire [2*`CPO_ID_W-1:0] m_axi_awid,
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
    input wire [2*`CPO_ID_W-1:0] m_axi_bid,
    input wire [2*`CPO_RESP_W-1:0] m_axi_bresp,
    input wire [2-1:0] m_axi_bvalid,
    output wire [2-1:0] m_axi_bready,
    output wire [2*`CPO_ID_W-1:0] m_axi_arid,
    output wire [2*`CPO_ADDR_W-1:0] m_axi_araddr,
    output wire [2*`CPO_LEN_W-1:0] m_axi_arlen,
    output wire [2*`CPO_SIZE_W-1:0] m_axi_arsize,
    output wire [2*`CPO_BURST_W-1:0] m_axi_arburst,
    output wire [2-1:0] m_axi_arlock,
    output wire [2*`CPO_CACHE_W-1:0] m_axi_arcache,
    output wire [2*`CPO_PROT_W-1:0] m_axi_arprot,
    output wire [2-1:0] m_axi_arvalid,
    input wire [2-1:0] m_axi_arready,
    input wire [2*`CPO_ID_W-1:0] m_axi_rid,
    input wire [2*`CPO_DATA_W-1:0] m_axi_rdata,
    input wire [2*`CPO_RESP_W-1:0] m_axi_rresp,
    input wire [2-1:0] m_axi_rlast,
    input wire [2-1:0] m_axi_rvalid,
    output wire [2-1:0] m_axi_rready,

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

    // Interrupt levels
    input  wire [2*`CPO_IRQ_W-1:0] irq_sync,
    output wire [2*`CPO_IRQ_W-1:0] core_irq,

    // Sequencer controls
    input wire [`CPO_SKEW_W-1:0] cfg_skew,
    input wire lock_active,
    input wire rep_record,
    input wire chk_direct,
    input wire chk_cut,
    input wire irq_freeze,
    input wire drain_req_p,
    input wire drain_req_c,
    input wire flush_req_p,
    input wire flush_req_c,
    input wire [1:0] offline_isolate,
    output wire chk_outstanding,

    // Delayed primary outputs
    output wire pri_awvalid,
    output wire [`CPO_AXI_A_W-1:0] pri_aw,
    output wire pri_wvalid,
    output wire [`CPO_AXI_WD_W-1:0] pri_w,
    output wire pri_arvalid,
    output wire [`CPO_AXI_A_W-1:0] pri_ar,
    output wire pri_bready,
    output wire pri_rready,
    output wire pri_drain_ack,
    output wire pri_flush_ack,
    output wire pri_ret_valid,
    output wire [`CPO_SIG_W-1:0] pri_ret_sig,

    // Checker outputs
    output wire chk_awvalid,
    output wire [`CPO_AXI_A_W-1:0] chk_aw,
    output wire chk_wvalid,
    output wire [`CPO_AXI_WD_W-1:0] chk_w,
    output wire chk_arvalid,
    output wire [`CPO_AXI_A_W-1:0] chk_ar,
    output wire chk_bready,
    output wire chk_rready,
    output wire chk_drain_ack,
    output wire chk_flush_ack,
    output wire chk_ret_valid,
    output wire [`CPO_SIG_W-1:0] chk_ret_sig
);

    localparam ID_W = `CPO_ID_W;
    localparam A_W = `CPO_AXI_A_W;
    localparam WD_W = `CPO_AXI_WD_W;
    localparam B_W = `CPO_ID_W + `CPO_RESP_W;
    localparam R_W = `CPO_ID_W + `CPO_DATA_W + `CPO_RESP_W + 1;
    localparam IRQ_W = `CPO_IRQ_W;
    localparam SIG_W = `CPO_SIG_W;
    localparam LINE_A_W = A_W + WD_W + A_W + SIG_W + 8;
    localparam LINE_B_W = B_W + R_W + IRQ_W + 7;

    // Core-side payloads
    wire [2*A_W-1:0] core_aw;
    wire [2*WD_W-1:0] core_w;
    wire [2*A_W-1:0] core_ar;

    // Queue and slice results
    wire [1:0] queue_awready;
    wire [1:0] queue_wready;
    wire [1:0] queue_arready;
    wire [1:0] slice_bvalid;
    wire [2*B_W-1:0] slice_b;
    wire [1:0] slice_rvalid;
    wire [2*R_W-1:0] slice_r;
    wire [1:0] port_awready;
    wire [1:0] port_wready;
    wire [1:0] port_arready;
    wire [1:0] port_bvalid;
    wire [1:0] port_rvalid;

    // Checker port
    wire checker_sunk;
    wire checker_axi_from_line;
    wire checker_control_from_line;
    wire checker_awready;
    wire checker_wready;
    wire checker_arready;
    wire checker_bvalid;
    wire [ID_W-1:0] checker_bid;
    wire [`CPO_RESP_W-1:0] checker_bresp;
    wire checker_rvalid;
    wire [ID_W-1:0] checker_rid;
    wire [`CPO_DATA_W-1:0] checker_rdata;
    wire [`CPO_RESP_W-1:0] checker_rresp;
    wire checker_rlast;

    // Delay lines
    wire [LINE_A_W-1:0] line_a_in;
    wire [LINE_A_W-1:0] line_a_out;
    wire [LINE_B_W-1:0] line_b_in;
    wire [LINE_B_W-1:0] line_b_out;
    wire line_awready;
    wire line_wready;
    wire line_arready;
    wire line_bvalid;
    wire [ID_W-1:0] line_bid;
    wire [`CPO_RESP_W-1:0] line_bresp;
    wire line_rvalid;
    wire [ID_W-1:0] line_rid;
    wire [`CPO_DATA_W-1:0] line_rdata;
    wire [`CPO_RESP_W-1:0] line_rresp;
    wire line_rlast;
    wire line_drain_req;
    wire line_flush_req;
    wire [IRQ_W-1:0] line_irq;

    // Retire signatures
    wire primary_ret_any;
    wire [SIG_W-1:0] primary_ret_sig;
    wire checker_ret_any;
    wire [SIG_W-1:0] checker_ret_sig;

    // Responder
    wire resp_aw_room;
    wire resp_ar_room;
    wire resp_bvalid;
    wire [ID_W-1:0] resp_bid;
    wire resp_rvalid;
    wire [ID_W-1:0] resp_rid;
    wire resp_rlast;

    // Interrupts
    reg [IRQ_W-1:0] frozen_irq_reg;
    reg [IRQ_W-1:0] frozen_irq_next;
    wire [IRQ_W-1:0] primary_irq;
    wire [IRQ_W-1:0] checker_irq;

    // Route the checker port
    // The checker is sunk in lock and while the responder runs. Its readies and responses
    // then come from line B or the responder, never from the fabric.
    assign checker_sunk = lock_active | chk_cut;
    assign checker_axi_from_line = lock_active & ~chk_direct & ~chk_cut;
    assign checker_control_from_line = lock_active & ~chk_direct;

    // Register both cores' channels
    genvar core;
    generate
        for (core = 0; core < 2; core = core + 1) begin : g_core
            wire sunk;
            wire blocked;
            wire aw_m_valid;
            wire [A_W-1:0] aw_m_data;
            wire w_m_valid;
            wire [WD_W-1:0] w_m_data;
            wire ar_m_valid;
            wire [A_W-1:0] ar_m_data;
            wire b_s_ready;
            wire r_s_ready;
            // The queues' own readies throttle the core, so their levels are left unread
            /* verilator lint_off UNUSEDSIGNAL */
            wire [1:0] aw_level;
            wire [1:0] w_level;
            wire [1:0] ar_level;
            /* verilator lint_on UNUSEDSIGNAL */

            assign sunk = (core == 1) & checker_sunk;
            assign blocked = sunk | offline_isolate[core];

            // Pack the core's requests
            assign core_aw[core*A_W+:A_W] = {
                s_axi_awid[core*ID_W+:ID_W],
                s_axi_awaddr[core*`CPO_ADDR_W+:`CPO_ADDR_W],
                s_axi_awlen[core*`CPO_LEN_W+:`CPO_LEN_W],
                s_axi_awsize[core*`CPO_SIZE_W+:`CPO_SIZE_W],
                s_axi_awburst[core*`CPO_BURST_W+:`CPO_BURST_W],
                s_axi_awlock[core],
                s_axi_awcache[core*`CPO_CACHE_W+:`CPO_CACHE_W],
                s_axi_awprot[core*`CPO_PROT_W+:`CPO_PROT_W]
            };
            assign core_w[core*WD_W+:WD_W] = {
                s_axi_wdata[core*`CPO_DATA_W+:`CPO_DATA_W],
                s_axi_wstrb[core*`CPO_STRB_W+:`CPO_STRB_W],
                s_axi_wlast[core]
            };
            assign core_ar[core*A_W+:A_W] = {
                s_axi_arid[core*ID_W+:ID_W],
                s_axi_araddr[core*`CPO_ADDR_W+:`CPO_ADDR_W],
                s_axi_arlen[core*`CPO_LEN_W+:`CPO_LEN_W],
                s_axi_arsize[core*`CPO_SIZE_W+:`CPO_SIZE_W],
                s_axi_arburst[core*`CPO_BURST_W+:`CPO_BURST_W],
                s_axi_arlock[core],
                s_axi_arcache[core*`CPO_CACHE_W+:`CPO_CACHE_W],
                s_axi_arprot[core*`CPO_PROT_W+:`CPO_PROT_W]
            };

            // Queue each request channel in two entries
            // The queue passes the same beats in the same cycles as a register slice, but the
            // mux's ready only moves its read pointer and never enables the data flops.
            cpo_fifo #(
                .WIDTH(A_W),
                .DEPTH(2)
            ) u_aw_queue (
                .clk(clk),
                .rst_n(rst_n),
                .in_valid(s_axi_awvalid[core] & ~blocked),
                .in_ready(queue_awready[core]),
                .in_data(core_aw[core*A_W+:A_W]),
                .out_valid(aw_m_valid),
                .out_ready(m_axi_awready[core] & ~blocked),
                .out_data(aw_m_data),
                .level(aw_level)
            );

            cpo_fifo #(
                .WIDTH(WD_W),
                .DEPTH(2)
            ) u_w_queue (
                .clk(clk),
                .rst_n(rst_n),
                .in_valid(s_axi_wvalid[core] & ~blocked),
                .in_ready(queue_wready[core]),
                .in_data(core_w[core*WD_W+:WD_W]),
                .out_valid(w_m_valid),
                .out_ready(m_axi_wready[core] & ~blocked),
                .out_data(w_m_data),
                .level(w_level)
            );

            cpo_fifo #(
                .WIDTH(A_W),
                .DEPTH(2)
            ) u_ar_queue (
                .clk(clk),
                .rst_n(rst_n),
                .in_valid(s_axi_arvalid[core] & ~blocked),
                .in_ready(queue_arready[core]),
                .in_data(core_ar[core*A_W+:A_W]),
                .out_valid(ar_m_valid),
                .out_ready(m_axi_arready[core] & ~blocked),
                .out_data(ar_m_data),
                .level(ar_level)
            );

            cpo_axi_slice #(
                .WIDTH(B_W)
            ) u_b_slice (
                .clk(clk),
                .rst_n(rst_n),
                .s_valid(m_axi_bvalid[core] & ~blocked),
                .s_ready(b_s_ready),
                .s_data({m_axi_bid[core*ID_W+:ID_W], m_axi_bresp[core*`CPO_RESP_W+:`CPO_RESP_W]}),
                .m_valid(slice_bvalid[core]),
                .m_ready(s_axi_bready[core] & ~blocked),
                .m_data(slice_b[core*B_W+:B_W])
            );

            cpo_axi_slice #(
                .WIDTH(R_W)
            ) u_r_slice (
                .clk(clk),
                .rst_n(rst_n),
                .s_valid(m_axi_rvalid[core] & ~blocked),
                .s_ready(r_s_ready),
                .s_data({
                    m_axi_rid[core*ID_W+:ID_W],
                    m_axi_rdata[core*`CPO_DATA_W+:`CPO_DATA_W],
                    m_axi_rresp[core*`CPO_RESP_W+:`CPO_RESP_W],
                    m_axi_rlast[core]
                }),
                .m_valid(slice_rvalid[core]),
                .m_ready(s_axi_rready[core] & ~blocked),
                .m_data(slice_r[core*R_W+:R_W])
            );

            // Keep an isolated core off the mux
            // A sunk checker's queues are already empty, as a bound assertion checks, so the
            // valids leave out the mode inputs and stay off their long paths. An isolated core
            // takes and drops any response, so a stray one can't block the partner's B or R path.
            assign m_axi_awvalid[core] = aw_m_valid & ~offline_isolate[core];
            assign m_axi_wvalid[core] = w_m_valid & ~offline_isolate[core];
            assign m_axi_arvalid[core] = ar_m_valid & ~offline_isolate[core];
            assign m_axi_bready[core] = offline_isolate[core] | (b_s_ready & ~sunk);
            assign m_axi_rready[core] = offline_isolate[core] | (r_s_ready & ~sunk);

            assign {
                m_axi_awid[core*ID_W+:ID_W],
                m_axi_awaddr[core*`CPO_ADDR_W+:`CPO_ADDR_W],
                m_axi_awlen[core*`CPO_LEN_W+:`CPO_LEN_W],
                m_axi_awsize[core*`CPO_SIZE_W+:`CPO_SIZE_W],
                m_axi_awburst[core*`CPO_BURST_W+:`CPO_BURST_W],
                m_axi_awlock[core],
                m_axi_awcache[core*`CPO_CACHE_W+:`CPO_CACHE_W],
                m_axi_awprot[core*`CPO_PROT_W+:`CPO_PROT_W]
            } = aw_m_data;
            assign {
                m_axi_wdata[core*`CPO_DATA_W+:`CPO_DATA_W],
                m_axi_wstrb[core*`CPO_STRB_W+:`CPO_STRB_W],
                m_axi_wlast[core]
            } = w_m_data;
            assign {
                m_axi_arid[core*ID_W+:ID_W],
                m_axi_araddr[core*`CPO_ADDR_W+:`CPO_ADDR_W],
                m_axi_arlen[core*`CPO_LEN_W+:`CPO_LEN_W],
                m_axi_arsize[core*`CPO_SIZE_W+:`CPO_SIZE_W],
                m_axi_arburst[core*`CPO_BURST_W+:`CPO_BURST_W],
                m_axi_arlock[core],
                m_axi_arcache[core*`CPO_CACHE_W+:`CPO_CACHE_W],
                m_axi_arprot[core*`CPO_PROT_W+:`CPO_PROT_W]
            } = ar_m_data;
        end
    endgenerate

    // Present nothing to an isolated core
    assign port_awready = queue_awready & ~offline_isolate;
    assign port_wready = queue_wready & ~offline_isolate;
    assign port_arready = queue_arready & ~offline_isolate;
    assign port_bvalid = slice_bvalid & ~offline_isolate;
    assign port_rvalid = slice_rvalid & ~offline_isolate;

    // Drive the primary from its slices
    assign s_axi_awready[0] = port_awready[0];
    assign s_axi_wready[0] = port_wready[0];
    assign s_axi_arready[0] = port_arready[0];
    assign s_axi_bvalid[0] = port_bvalid[0];
    assign {s_axi_bid[0+:ID_W], s_axi_bresp[0+:`CPO_RESP_W]} = slice_b[0+:B_W];
    assign s_axi_rvalid[0] = port_rvalid[0];
    assign {
        s_axi_rid[0+:ID_W],
        s_axi_rdata[0+:`CPO_DATA_W],
        s_axi_rresp[0+:`CPO_RESP_W],
        s_axi_rlast[0]
    } = slice_r[0+:R_W];

    // Hash both retire ports
    cpo_ret_sig u_primary_sig (
        .ret_valid(core_ret_valid[0+:`CPO_RET_SLOTS]),
        .ret_pc(core_ret_pc[0+:`CPO_RET_SLOTS*`CPO_RET_PC_W]),
        .ret_insn(core_ret_insn[0+:`CPO_RET_SLOTS*`CPO_RET_INSN_W]),
        .ret_rd(core_ret_rd[0+:`CPO_RET_SLOTS*`CPO_RET_RD_W]),
        .ret_wen(core_ret_wen[0+:`CPO_RET_SLOTS]),
        .ret_wdata(core_ret_wdata[0+:`CPO_RET_SLOTS*`CPO_RET_DATA_W]),
        .ret_any(primary_ret_any),
        .ret_sig(primary_ret_sig)
    );

    cpo_ret_sig u_checker_sig (
        .ret_valid(core_ret_valid[`CPO_RET_SLOTS+:`CPO_RET_SLOTS]),
        .ret_pc(core_ret_pc[`CPO_RET_SLOTS*`CPO_RET_PC_W+:`CPO_RET_SLOTS*`CPO_RET_PC_W]),
        .ret_insn(core_ret_insn[`CPO_RET_SLOTS*`CPO_RET_INSN_W+:`CPO_RET_SLOTS*`CPO_RET_INSN_W]),
        .ret_rd(core_ret_rd[`CPO_RET_SLOTS*`CPO_RET_RD_W+:`CPO_RET_SLOTS*`CPO_RET_RD_W]),
        .ret_wen(core_ret_wen[`CPO_RET_SLOTS+:`CPO_RET_SLOTS]),
        .ret_wdata(core_ret_wdata[`CPO_RET_SLOTS*`CPO_RET_DATA_W+:`CPO_RET_SLOTS*`CPO_RET_DATA_W]),
        .ret_any(checker_ret_any),
        .ret_sig(checker_ret_sig)
    );

    // Record the primary's outputs
    assign line_a_in = {
        s_axi_awvalid[0],
        core_aw[0+:A_W],
        s_axi_wvalid[0],
        core_w[0+:WD_W],
        s_axi_arvalid[0],
        core_ar[0+:A_W],
        s_axi_bready[0],
        s_axi_rready[0],
        core_drain_ack[0],
        core_flush_ack[0],
        primary_ret_any,
        primary_ret_sig
    };

    cpo_delay_line #(
        .WIDTH(LINE_A_W),
        .DEPTH(MAX_SKEW)
    ) u_line_a (
        .clk(clk),
        .rst_n(rst_n),
        .record(rep_record),
        .skew(cfg_skew),
        .in_data(line_a_in),
        .out_data(line_a_out)
    );

    assign {
        pri_awvalid,
        pri_aw,
        pri_wvalid,
        pri_w,
        pri_arvalid,
        pri_ar,
        pri_bready,
        pri_rready,
        pri_drain_ack,
        pri_flush_ack,
        pri_ret_valid,
        pri_ret_sig
    } = line_a_out;

    // Record the primary's inputs
    assign line_b_in = {
        s_axi_awready[0],
        s_axi_wready[0],
        s_axi_arready[0],
        s_axi_bvalid[0],
        s_axi_bid[0+:ID_W],
        s_axi_bresp[0+:`CPO_RESP_W],
        s_axi_rvalid[0],
        s_axi_rid[0+:ID_W],
        s_axi_rdata[0+:`CPO_DATA_W],
        s_axi_rresp[0+:`CPO_RESP_W],
        s_axi_rlast[0],
        core_drain_req[0],
        core_flush_req[0],
        core_irq[0+:IRQ_W]
    };

    cpo_delay_line #(
        .WIDTH(LINE_B_W),
        .DEPTH(MAX_SKEW)
    ) u_line_b (
        .clk(clk),
        .rst_n(rst_n),
        .record(rep_record),
        .skew(cfg_skew),
        .in_data(line_b_in),
        .out_data(line_b_out)
    );

    assign {
        line_awready,
        line_wready,
        line_arready,
        line_bvalid,
        line_bid,
        line_bresp,
        line_rvalid,
        line_rid,
        line_rdata,
        line_rresp,
        line_rlast,
        line_drain_req,
        line_flush_req,
        line_irq
    } = line_b_out;

    // Track and answer the checker's requests
    cpo_chk_responder #(
        .ID_W (ID_W),
        .LEN_W(`CPO_LEN_W)
    ) u_responder (
        .clk(clk),
        .rst_n(rst_n),
        .track(checker_sunk),
        .cut(chk_cut),
        .aw_accept(s_axi_awvalid[1] & checker_awready),
        .aw_id(s_axi_awid[ID_W+:ID_W]),
        .w_last_accept(s_axi_wvalid[1] & checker_wready & s_axi_wlast[1]),
        .ar_accept(s_axi_arvalid[1] & checker_arready),
        .ar_id(s_axi_arid[ID_W+:ID_W]),
        .ar_len(s_axi_arlen[`CPO_LEN_W+:`CPO_LEN_W]),
        .line_b_accept(checker_axi_from_line & line_bvalid & s_axi_bready[1]),
        .line_b_id(line_bid),
        .line_r_accept(checker_axi_from_line & line_rvalid & s_axi_rready[1]),
        .line_r_id(line_rid),
        .line_r_last(line_rlast),
        .aw_room(resp_aw_room),
        .ar_room(resp_ar_room),
        .resp_bvalid(resp_bvalid),
        .resp_bid(resp_bid),
        .resp_bready(s_axi_bready[1]),
        .resp_rvalid(resp_rvalid),
        .resp_rid(resp_rid),
        .resp_rlast(resp_rlast),
        .resp_rready(s_axi_rready[1]),
        .outstanding(chk_outstanding)
    );

    // Select the checker's AXI inputs
    assign checker_awready = chk_cut ? resp_aw_room : checker_axi_from_line & line_awready;
    assign checker_wready = chk_cut | (checker_axi_from_line & line_wready);
    assign checker_arready = chk_cut ? resp_ar_room : checker_axi_from_line & line_arready;
    assign checker_bvalid = chk_cut ? resp_bvalid : checker_axi_from_line & line_bvalid;
    assign checker_bid = chk_cut ? resp_bid : line_bid;
    assign checker_bresp = chk_cut ? `CPO_RESP_OKAY : line_bresp;
    assign checker_rvalid = chk_cut ? resp_rvalid : checker_axi_from_line & line_rvalid;
    assign checker_rid = chk_cut ? resp_rid : line_rid;
    assign checker_rdata = chk_cut ? {`CPO_DATA_W{1'b0}} : line_rdata;
    assign checker_rresp = chk_cut ? `CPO_RESP_OKAY : line_rresp;
    assign checker_rlast = chk_cut ? resp_rlast : line_rlast;

    assign s_axi_awready[1] = checker_sunk ? checker_awready : port_awready[1];
    assign s_axi_wready[1] = checker_sunk ? checker_wready : port_wready[1];
    assign s_axi_arready[1] = checker_sunk ? checker_arready : port_arready[1];
    assign s_axi_bvalid[1] = checker_sunk ? checker_bvalid : port_bvalid[1];
    assign {s_axi_bid[ID_W+:ID_W], s_axi_bresp[`CPO_RESP_W+:`CPO_RESP_W]} =
        checker_sunk ? {checker_bid, checker_bresp} : slice_b[B_W+:B_W];
    assign s_axi_rvalid[1] = checker_sunk ? checker_rvalid : port_rvalid[1];
    assign {
        s_axi_rid[ID_W+:ID_W],
        s_axi_rdata[`CPO_DATA_W+:`CPO_DATA_W],
        s_axi_rresp[`CPO_RESP_W+:`CPO_RESP_W],
        s_axi_rlast[1]
    } = checker_sunk ? {checker_rid, checker_rdata, checker_rresp, checker_rlast} : slice_r[R_W+:R_W];

    // Route drain and flush requests
    assign core_drain_req[0] = drain_req_p;
    assign core_flush_req[0] = flush_req_p;
    assign core_drain_req[1] = checker_control_from_line ? line_drain_req : drain_req_c;
    assign core_flush_req[1] = checker_control_from_line ? line_flush_req : flush_req_c;

    // Hold the primary's levels while frozen
    always @* begin
        frozen_irq_next = irq_freeze ? frozen_irq_reg : irq_sync[0+:IRQ_W];
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            frozen_irq_reg <= {IRQ_W{1'b0}};
        end else begin
            frozen_irq_reg <= frozen_irq_next;
        end
    end

    // Deliver interrupt levels
    // A frozen or locked checker takes the primary's levels. Both cores then hold the same
    // pending bits when their states are read and compared.
    assign primary_irq = irq_freeze ? frozen_irq_reg : irq_sync[0+:IRQ_W];
    assign checker_irq = checker_control_from_line ? line_irq
        : (lock_active | irq_freeze) ? primary_irq : irq_sync[IRQ_W+:IRQ_W];
    // An isolated core keeps its own levels, even while a fault freezes the pair's
    assign core_irq = {
        offline_isolate[1] ? irq_sync[IRQ_W+:IRQ_W] : checker_irq,
        offline_isolate[0] ? irq_sync[0+:IRQ_W] : primary_irq
    };

    // Offer the checker's outputs as they appear
    assign chk_awvalid = s_axi_awvalid[1];
    assign chk_aw = core_aw[A_W+:A_W];
    assign chk_wvalid = s_axi_wvalid[1];
    assign chk_w = core_w[WD_W+:WD_W];
    assign chk_arvalid = s_axi_arvalid[1];
    assign chk_ar = core_ar[A_W+:A_W];
    assign chk_bready = s_axi_bready[1];
    assign chk_rready = s_axi_rready[1];
    assign chk_drain_ack = core_drain_ack[1];
    assign chk_flush_ack = core_flush_ack[1];
    assign chk_ret_valid = checker_ret_any;
    assign chk_ret_sig = checker_ret_sig;

endmodule
