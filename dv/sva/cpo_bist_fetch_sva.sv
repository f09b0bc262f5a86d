// Pattern stream fetch checks

`include "cpo_bist_defs.vh"

module cpo_bist_fetch_sva (
    input logic clk,
    input logic rst_n,
    input logic [`CPO_BIST_BEAT_IDX_W-1:0] act_base,
    input logic [`CPO_BIST_PATTERNS_W-1:0] act_patterns,
    input logic [`CPO_BIST_LENGTH_W-1:0] act_length,
    input logic [`CPO_BIST_INIT_W-1:0] act_init,
    input logic fetch_start,
    input logic fetch_stop,
    input logic take,
    input logic [`CPO_BIST_CHANNELS-1:0] slice,
    input logic stream_ready,
    input logic fetch_error,
    input logic idle,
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
    input logic [`CPO_BIST_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic store,
    input logic head_valid,
    input logic [5:0] level,
    input logic [5:0] reserved,
    input logic [5:0] outstanding,
    input logic [5:0] drop
);

    localparam logic [5:0] BUFFER_BEATS = `CPO_BIST_BUFFER_BEATS;
    localparam int SLICES_PER_BEAT = `CPO_BIST_DATA_W / `CPO_BIST_CHANNELS;
    localparam logic [7:0] BURST_BEATS = `CPO_BIST_BURST_BEATS;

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

    logic [`CPO_BIST_DATA_W-1:0] model_queue[$];
    logic [63:0] model_owed;
    logic [63:0] model_drop;
    int model_slice;
    logic model_stopped;
    logic [63:0] stream_beats;
    logic [63:0] stream_next;
    logic [63:0] stream_issued;
    logic stream_limited;
    logic error_reported;
    logic after_reset;

    // Mirror the stream: kept beats, dropped beats and the slice position
    always @(posedge clk) begin
        if (!rst_n) begin
            model_queue.delete();
            model_owed <= 0;
            model_drop <= 0;
            model_slice <= 0;
            model_stopped <= 1'b1;
            error_reported <= 1'b0;
        end else begin
            logic [63:0] owed;
            logic [63:0] drop_count;
            owed = model_owed;
            drop_count = model_drop;
            if (m_axi_arvalid && m_axi_arready) begin
                owed = owed + 64'(m_axi_arlen) + 1;
            end
            if (m_axi_rvalid && m_axi_rready && owed > 0) begin
                owed = owed - 1;
                if (drop_count > 0) begin
                    drop_count = drop_count - 1;
                end else begin
                    model_queue.push_back(m_axi_rdata);
                end
            end
            if (take && model_queue.size() != 0) begin
                if (model_slice == SLICES_PER_BEAT - 1) begin
                    void'(model_queue.pop_front());
                    model_slice <= 0;
                end else begin
                    model_slice <= model_slice + 1;
                end
            end
            if (fetch_start || fetch_stop) begin
                model_queue.delete();
                model_slice <= 0;
                drop_count = owed;
                if (m_axi_arvalid && !m_axi_arready) begin
                    drop_count = drop_count + 64'(m_axi_arlen) + 1;
                end
            end
            model_owed <= owed;
            model_drop <= drop_count;
            if (fetch_start) begin
                model_stopped  <= 1'b0;
                error_reported <= 1'b0;
            end else if (fetch_stop) begin
                model_stopped <= 1'b1;
            end else if (fetch_error) begin
                error_reported <= 1'b1;
            end
        end
    end

    // Size the stream from the settings and follow its addresses
    always @(posedge clk) begin
        if (!rst_n) begin
            stream_beats <= 0;
            stream_next <= 0;
            stream_issued <= 0;
            stream_limited <= 1'b0;
        end else if (fetch_start) begin
            stream_beats <= (64'(act_patterns) *
                (64'(act_init) + 64'(act_length) + `CPO_BIST_PIPE) + 15) >> 4;
            stream_next <= 64'(act_base);
            stream_issued <= 0;
            stream_limited <= 1'b1;
        end else if (fetch_stop) begin
            stream_limited <= 1'b0;
        end else if (m_axi_arvalid && m_axi_arready && stream_limited) begin
            stream_next   <= stream_next + 64'(m_axi_arlen) + 1;
            stream_issued <= stream_issued + 64'(m_axi_arlen) + 1;
        end
    end

    always @(posedge clk) begin
        after_reset <= rst_n;
    end

    // Check the fixed AR fields
    a_ar_fixed :
    assert property (m_axi_arvalid |->
        (m_axi_arid == `CPO_BIST_AXI_ID) && (m_axi_arsize == 3'd4) &&
        (m_axi_arburst == 2'b01) && !m_axi_arlock &&
        (m_axi_arcache == `CPO_BIST_ARCACHE) && (m_axi_arprot == `CPO_BIST_ARPROT));

    // Check the burst shape
    a_arlen_max :
    assert property (m_axi_arvalid |-> m_axi_arlen < BURST_BEATS);

    a_araddr_aligned :
    assert property (m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0);

    a_no_4k_cross :
    assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

    a_no_group_cross :
    assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[6:4]} + m_axi_arlen[3:0] < 4'd8);

    // Check the AR payload is held until taken
    a_ar_stable :
    assert property (disable iff ($sampled(reset_recent)) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
        m_axi_araddr
    ) && $stable(
        m_axi_arlen
    ));

    // Check the beats asked for are the stream's, in order, each once
    a_ar_in_order :
    assert property (m_axi_arvalid && m_axi_arready && stream_limited |->
        m_axi_araddr[`CPO_BIST_ADDR_W-1:4] == stream_next[`CPO_BIST_BEAT_IDX_W-1:0]);

    a_ar_within_stream :
    assert property (m_axi_arvalid && m_axi_arready && stream_limited |->
        stream_issued + 64'(m_axi_arlen) + 1 <= stream_beats);

    a_ar_full_group :
    assert property (m_axi_arvalid && m_axi_arready && stream_limited &&
        (stream_issued + 64'(m_axi_arlen) + 1 < stream_beats) |->
        m_axi_araddr[6:4] + m_axi_arlen[2:0] == 3'd7);

    // Check no burst starts after a stop
    a_no_ar_after_stop :
    assert property (model_stopped && !m_axi_arvalid && !fetch_start |=> !m_axi_arvalid);

    // Check the room rule and the buffer bound
    a_room :
    assert property (reserved <= BUFFER_BEATS);

    a_reserved_sum :
    assert property (32'(level) + 32'(outstanding) - 32'(drop) == 32'(reserved));

    a_drop_bound :
    assert property (drop <= outstanding);

    a_no_overflow :
    assert property (store |-> level < BUFFER_BEATS);

    a_outstanding_model :
    assert property (64'(outstanding) ==
        model_owed + (m_axi_arvalid ? 64'(m_axi_arlen) + 64'd1 : 64'd0));

    // Check the read channel stays open from cycle 1 on
    a_rready_open :
    assert property (after_reset |-> m_axi_rready);

    a_rready_reset :
    assert property (disable iff (1'b0) !rst_n |=> !m_axi_rready && !m_axi_arvalid);

    // Check no beat is kept after a stop
    a_no_store_after_stop :
    assert property (model_stopped |-> !store);

    a_store_model :
    assert property (store |-> m_axi_rvalid && m_axi_rready && model_drop == 0);

    // Check the slices against the mirrored stream
    a_take_valid :
    assert property (take |-> head_valid && model_queue.size() != 0);

    a_slice_data :
    assert property (take && model_queue.size() != 0 |->
        slice == model_queue[0][model_slice*`CPO_BIST_CHANNELS+:`CPO_BIST_CHANNELS]);

    a_ready_means_valid :
    assert property (stream_ready && !fetch_start && !fetch_stop |=> head_valid);

    a_slice_stable :
    assert property (disable iff ($sampled(reset_recent)) head_valid && !take && !fetch_start && !fetch_stop |=> $stable(slice));

    // Check the idle flag and the error report
    a_idle :
    assert property (idle == (outstanding == 6'd0));

    a_error_once :
    assert property (fetch_error |-> !error_reported && !model_stopped);

    a_error_cause :
    assert property (fetch_error |-> m_axi_rvalid && m_axi_rready &&
        ((m_axi_rresp == 2'b10) || (m_axi_rresp == 2'b11)));

    // Count error reports since the last stream start
    logic [1:0] error_pulses;

    always @(posedge clk) begin
        if (!rst_n || fetch_start) begin
            error_pulses <= 2'd0;
        end else if (fetch_error && (error_pulses != 2'd2)) begin
            error_pulses <= error_pulses + 2'd1;
        end
    end

    a_error_pulse_once :
    assert property (fetch_error |-> error_pulses == 2'd0);

    // Check the slave answers only bursts asked for
    a_beat_owed :
    assert property (m_axi_rvalid && m_axi_rready |-> model_owed > 0);

endmodule

bind cpo_bist_fetch cpo_bist_fetch_sva u_fetch_sva (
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
    .idle(idle),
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
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .store(store),
    .head_valid(head_valid_reg),
    .level(level_reg),
    .reserved(reserved_reg),
    .outstanding(outstanding_reg),
    .drop(drop_reg)
);
