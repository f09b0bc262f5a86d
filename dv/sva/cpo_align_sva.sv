// State transfer checks

`include "cpo_defs.vh"

module cpo_align_sva (
    input logic clk,
    input logic rst_n,
    input logic align_start,
    input logic [1:0] align_op,
    input logic align_done,
    input logic align_fail,
    input logic [`CPO_BOOT_W-1:0] cfg_boot,
    input logic [`CPO_BOOT_W-1:0] cfg_pboot,
    input logic boot_take,
    input logic [1:0] ck_st_valid,
    input logic [1:0] ck_st_ready,
    input logic [1:0] ck_st_rvalid,
    input logic [1:0] core_st_valid,
    input logic [1:0] core_st_ready,
    input logic [1:0] core_st_write,
    input logic [2*`CPO_ST_ADDR_W-1:0] core_st_addr,
    input logic [2*`CPO_ST_DATA_W-1:0] core_st_wdata,
    input logic [1:0] core_st_rvalid,
    input logic img_we,
    input logic busy,
    input logic [2:0] state,
    input logic [1:0] buffer_push,
    input logic [1:0] buffer_ready,
    input logic [3:0] outstanding_p,
    input logic [3:0] outstanding_c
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

    localparam logic [2:0] STATE_COPY = 3'd1;
    localparam logic [2:0] STATE_VERIFY = 3'd3;

    localparam logic [2:0] STATE_CTRL = 3'd2;
    localparam logic [2:0] STATE_BOOT = 3'd4;

    logic [1:0] outstanding_any;
    logic [`CPO_BOOT_W-1:0] boot_taken;
    logic [`CPO_BOOT_W-1:0] pboot_taken;
    logic [`CPO_BOOT_W-1:0] boot_for_op;
    logic [`CPO_BOOT_W-1:0] pboot_for_op;

    assign outstanding_any = {outstanding_c != 4'd0, outstanding_p != 4'd0};

    // Keep the boot addresses seen when the exit or clear started, and those in force when
    // the operation itself starts, which a later clear must not change
    always @(posedge clk) begin
        if (boot_take) begin
            boot_taken  <= cfg_boot;
            pboot_taken <= cfg_pboot;
        end
        if (align_start && !busy) begin
            boot_for_op  <= boot_take ? cfg_boot : boot_taken;
            pboot_for_op <= boot_take ? cfg_pboot : pboot_taken;
        end
    end

    // Check the PC writes carry the addresses taken at the start
    a_boot_checker :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        (state == STATE_CTRL) && $past(state == STATE_BOOT) && core_st_valid[1] && core_st_write[1] |->
        (core_st_addr[`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W] == `CPO_ST_PC_WORD) &&
        (core_st_wdata[`CPO_ST_DATA_W+:`CPO_ST_DATA_W] == boot_for_op));

    a_boot_primary :
    assert property (@(posedge clk) disable iff ($sampled(reset_recent))
        (state == STATE_CTRL) && $past(state == STATE_BOOT) && core_st_valid[0] && core_st_write[0] |->
        (core_st_addr[0+:`CPO_ST_ADDR_W] == `CPO_ST_PC_WORD) &&
        (core_st_wdata[0+:`CPO_ST_DATA_W] == pboot_for_op));

    // Check operation control
    a_start_when_idle :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) align_start |-> !busy);

    a_start_op_code :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        align_start |-> align_op != 2'd3);

    a_done_pulse :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        align_done |=> !align_done);

    a_fail_with_done :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) align_fail |-> align_done);

    a_done_goes_idle :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) align_done |-> !busy);

    // Check own requests are held until taken
    for (genvar core = 0; core < 2; core++) begin : g_core
        logic [`CPO_ST_ADDR_W+`CPO_ST_DATA_W:0] request_word;
        logic [`CPO_ST_ADDR_W+`CPO_ST_DATA_W:0] request_word_q;
        logic request_stalled;

        assign request_word = {
            core_st_write[core],
            core_st_addr[core*`CPO_ST_ADDR_W+:`CPO_ST_ADDR_W],
            core_st_wdata[core*`CPO_ST_DATA_W+:`CPO_ST_DATA_W]
        };
        assign request_stalled = busy && core_st_valid[core] && !core_st_ready[core];

        always @(posedge clk) request_word_q <= request_word;

        a_request_held :
        assert property (@(posedge clk) disable iff ($sampled(reset_recent))
            request_stalled |=> core_st_valid[core] && (request_word == request_word_q));

        a_buffer_never_full :
        assert property (@(posedge clk) disable iff (!$sampled(rst_n))
            buffer_push[core] |-> buffer_ready[core]);

        a_response_expected :
        assert property (@(posedge clk) disable iff (!$sampled(rst_n))
            busy && core_st_rvalid[core] |-> outstanding_any[core]);
    end

    a_outstanding_bound :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        (outstanding_p <= 4'd8) && (outstanding_c <= 4'd8));

    a_done_all_answered :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        align_done |-> outstanding_any == 2'b00);

    // Check the pass-through
    a_idle_pass :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !busy |-> (core_st_valid == ck_st_valid) && (ck_st_ready == core_st_ready) &&
        (ck_st_rvalid == core_st_rvalid));

    a_busy_blocks_checkpoint :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        busy |-> (ck_st_ready == 2'b00) && (ck_st_rvalid == 2'b00));

    a_image_in_verify :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        img_we |-> state == STATE_VERIFY);

    c_recopy :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n))
        (state == STATE_VERIFY) ##1 (state == STATE_COPY));
    c_take_while_busy :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n)) boot_take && busy);
    c_fail :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n)) align_fail);
    c_both_buffers_used :
    cover property (@(posedge clk) disable iff (!$sampled(rst_n)) &buffer_push);

endmodule

bind cpo_align cpo_align_sva u_align_sva (
    .clk(clk),
    .rst_n(rst_n),
    .align_start(align_start),
    .align_op(align_op),
    .align_done(align_done),
    .align_fail(align_fail),
    .cfg_boot(cfg_boot),
    .cfg_pboot(cfg_pboot),
    .boot_take(boot_take),
    .ck_st_valid(ck_st_valid),
    .ck_st_ready(ck_st_ready),
    .ck_st_rvalid(ck_st_rvalid),
    .core_st_valid(core_st_valid),
    .core_st_ready(core_st_ready),
    .core_st_write(core_st_write),
    .core_st_addr(core_st_addr),
    .core_st_wdata(core_st_wdata),
    .core_st_rvalid(core_st_rvalid),
    .img_we(img_we),
    .busy(busy),
    .state(state_reg),
    .buffer_push(buffer_push),
    .buffer_ready(buffer_ready),
    .outstanding_p(g_core[0].outstanding_reg),
    .outstanding_c(g_core[1].outstanding_reg)
);
