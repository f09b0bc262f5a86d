// Gated write buffer checks

`include "cpo_defs.vh"

module cpo_gate_sva #(
    parameter int LINES = `CPO_LINES
) (
    input logic clk,
    input logic rst_n,

    // Pair side
    input logic [`CPO_ADDR_W-1:0] s_axi_awaddr,
    input logic [`CPO_LEN_W-1:0] s_axi_awlen,
    input logic [`CPO_SIZE_W-1:0] s_axi_awsize,
    input logic [`CPO_BURST_W-1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [`CPO_CACHE_W-1:0] s_axi_awcache,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic [`CPO_FID_W-1:0] s_axi_bid,
    input logic [`CPO_RESP_W-1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic s_axi_arlock,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [`CPO_FID_W-1:0] s_axi_rid,
    input logic [`CPO_DATA_W-1:0] s_axi_rdata,
    input logic [`CPO_RESP_W-1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,

    // Fabric side
    input logic [`CPO_FID_W-1:0] m_axi_awid,
    input logic [`CPO_ADDR_W-1:0] m_axi_awaddr,
    input logic [`CPO_LEN_W-1:0] m_axi_awlen,
    input logic [`CPO_SIZE_W-1:0] m_axi_awsize,
    input logic [`CPO_BURST_W-1:0] m_axi_awburst,
    input logic m_axi_awlock,
    input logic [`CPO_CACHE_W-1:0] m_axi_awcache,
    input logic [`CPO_PROT_W-1:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`CPO_DATA_W-1:0] m_axi_wdata,
    input logic [`CPO_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [`CPO_FID_W-1:0] m_axi_arid,
    input logic [`CPO_ADDR_W-1:0] m_axi_araddr,
    input logic [`CPO_LEN_W-1:0] m_axi_arlen,
    input logic [`CPO_SIZE_W-1:0] m_axi_arsize,
    input logic [`CPO_BURST_W-1:0] m_axi_arburst,
    input logic m_axi_arlock,
    input logic [`CPO_CACHE_W-1:0] m_axi_arcache,
    input logic [`CPO_PROT_W-1:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,

    // Control and state
    input logic lock_active,
    input logic gate_discard,
    input logic epoch_commit,
    input logic gate_ckpt_req,
    input logic gate_empty,
    input logic gate_open_busy,
    input logic pass_reg,
    input logic [$clog2(LINES):0] head_reg,
    input logic [$clog2(LINES):0] commit_reg,
    input logic [$clog2(LINES):0] tail_reg,
    input logic [LINES-1:0] tail_onehot_reg,
    input logic [$clog2(LINES):0] ack_ptr,
    input logic [LINES-1:0] line_valid_reg,
    input logic [LINES-1:0] line_open_reg,
    input logic [LINES-1:0] line_unacked_reg,
    input logic full,
    input logic free_go,
    input logic [LINES-1:0] fwd_held_lines,
    input logic [LINES-1:0] read_held_lines,
    input logic ar_in_crosses,
    input logic aw_in_refuse
);

    localparam int IDX_W = $clog2(LINES);
    localparam int PTR_W = IDX_W + 1;
    localparam int SPEC_OPEN_LIMIT = LINES * 11 / 16;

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

    // Distances around the ring, from the oldest line
    logic [PTR_W-1:0] to_ack;
    logic [PTR_W-1:0] to_commit;
    logic [PTR_W-1:0] to_tail;
    logic [PTR_W-1:0] open_count;

    assign to_ack = ack_ptr - head_reg;
    assign to_commit = commit_reg - head_reg;
    assign to_tail = tail_reg - head_reg;
    assign open_count = tail_reg - commit_reg;

    // Check the outputs hold until taken
    a_m_aw_held :
    assert property (disable iff ($sampled(reset_recent)) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
        {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
         m_axi_awcache, m_axi_awprot}
    ));

    a_m_w_held :
    assert property (disable iff ($sampled(reset_recent)) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
        {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
    ));

    a_m_ar_held :
    assert property (disable iff ($sampled(reset_recent)) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
        {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
         m_axi_arcache, m_axi_arprot}
    ));

    a_s_b_held :
    assert property (disable iff ($sampled(reset_recent)) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
        {s_axi_bid, s_axi_bresp}
    ));

    a_s_r_held :
    assert property (disable iff ($sampled(reset_recent)) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
    ));

    // Note the reset edges of the last two cycles
    logic reset_edge_q;
    logic reset_edge_q2;

    always @(posedge clk) begin
        reset_edge_q  <= !rst_n;
        reset_edge_q2 <= reset_edge_q;
    end

    // Check nothing is taken or offered from the first reset edge through cycle 0
    a_reset_closed :
    assert property (disable iff (1'b0) reset_edge_q === 1'b1 |-> !s_axi_awready &&
        !s_axi_wready && !s_axi_arready && !m_axi_bready && !m_axi_rready);

    a_reset_quiet :
    assert property (disable iff (1'b0) reset_edge_q === 1'b1 |-> !m_axi_awvalid &&
        !m_axi_wvalid && !m_axi_arvalid && !s_axi_bvalid && !s_axi_rvalid);

    // Check every port is open in cycle 1
    a_open_in_cycle_1 :
    assert property (reset_edge_q2 === 1'b1 && reset_edge_q === 1'b0 |-> s_axi_awready &&
        s_axi_wready && s_axi_arready && m_axi_bready && m_axi_rready);

    // Check the pointer order head, ack, commit, tail
    a_ack_before_commit :
    assert property (to_ack <= to_commit);

    a_commit_before_tail :
    assert property (to_commit <= to_tail);

    a_tail_in_range :
    assert property (to_tail <= PTR_W'(LINES));

    a_full_flag :
    assert property (full == (to_tail == PTR_W'(LINES)));

    // Check valid and open bits follow the pointers
    for (genvar line = 0; line < LINES; line++) begin : g_line
        logic [IDX_W-1:0] from_head;
        logic [IDX_W-1:0] from_commit;

        assign from_head   = IDX_W'(line) - head_reg[IDX_W-1:0];
        assign from_commit = IDX_W'(line) - commit_reg[IDX_W-1:0];

        a_valid_in_ring :
        assert property (line_valid_reg[line] |-> ({1'b0, from_head} < to_tail));

        a_waiting_line_valid :
        assert property (({1'b0, from_head} >= to_ack) && ({1'b0, from_head} < to_tail) |->
            line_valid_reg[line]);

        a_open_in_epoch :
        assert property (line_open_reg[line] == ({1'b0, from_commit} < open_count));

        a_unacked_by_pointers :
        assert property (line_valid_reg[line] |->
            line_unacked_reg[line] == ({1'b0, from_head} >= to_ack));
    end

    // Check a line is freed only after its response and once no read needs it
    a_free_after_b :
    assert property (free_go |-> (to_ack != '0 || (m_axi_bvalid && !pass_reg)) &&
        !fwd_held_lines[head_reg[IDX_W-1:0]] && !read_held_lines[head_reg[IDX_W-1:0]]);

    // Check a line that a job still has to read stays valid
    // A discard clears the open lines at the end of its first cycle, and a job drops them from
    // its map one edge later. So only in the cycle after a discard starts may a held line be
    // invalid, and then only a line that was open.
    logic discard_seen;
    logic discard_freeing;
    logic [LINES-1:0] open_before;

    always @(posedge clk) begin
        if (!rst_n) begin
            discard_seen <= 1'b0;
            discard_freeing <= 1'b0;
        end else begin
            discard_seen <= gate_discard;
            discard_freeing <= gate_discard && !discard_seen;
        end
        open_before <= line_open_reg;
    end

    a_job_line_kept :
    assert property (!discard_freeing |-> (fwd_held_lines & ~line_valid_reg) == '0);

    a_job_line_discarded :
    assert property (discard_freeing |-> (fwd_held_lines & ~line_valid_reg & ~open_before) == '0);

    // Check the open limit requests a checkpoint
    // The limit comes from the specification's formula, not from the RTL's own constant.
    a_limit_requests :
    assert property (lock_active && !gate_discard && open_count >= PTR_W'(SPEC_OPEN_LIMIT) |->
        ##[0:4] (gate_ckpt_req || epoch_commit || gate_discard || !lock_active));

    // Check the drain keeps fabric write order
    logic [15:0] drain_outstanding;
    logic device_outstanding;
    logic drain_aw;
    logic device_aw;

    assign drain_aw  = !pass_reg && m_axi_awvalid && m_axi_awready;
    assign device_aw = drain_aw && !m_axi_awcache[`CPO_CACHE_MODIFIABLE];

    always @(posedge clk) begin
        if (!rst_n) begin
            drain_outstanding  <= '0;
            device_outstanding <= 1'b0;
        end else begin
            drain_outstanding <= drain_outstanding + 16'(drain_aw) -
                16'(!pass_reg && m_axi_bvalid && m_axi_bready);
            if (device_aw) begin
                device_outstanding <= 1'b1;
            end else if (m_axi_bvalid && m_axi_bready) begin
                device_outstanding <= 1'b0;
            end
        end
    end

    a_device_line_alone :
    assert property (device_aw |-> drain_outstanding == '0);

    a_nothing_passes_device_line :
    assert property (device_outstanding |-> !drain_aw);

    a_normal_line_id :
    assert property (drain_aw && m_axi_awcache[`CPO_CACHE_MODIFIABLE] |->
        m_axi_awid == `CPO_NORMAL_FID && m_axi_awsize == `CPO_SIZE_16B &&
        m_axi_awburst == `CPO_BURST_INCR &&
        32'(m_axi_awaddr[5:4]) + 32'(m_axi_awlen) < `CPO_BEATS_PER_LINE);

    // Check the buffer answers every B from the fabric itself in lock
    a_lock_buffers :
    assert property (lock_active && !pass_reg |-> m_axi_bready);

    // Check mode changes wait for an idle gate
    a_pass_after_empty :
    assert property (disable iff ($sampled(reset_recent)) $rose(
        pass_reg
    ) |-> $past(
        ack_ptr == tail_reg && line_valid_reg == '0 && !lock_active
    ));

    a_no_write_after_exit :
    assert property (!pass_reg && !lock_active && !gate_discard |-> !s_axi_awready);

    a_no_exclusive_after_exit :
    assert property (!pass_reg && !lock_active && !gate_discard && s_axi_arvalid &&
        (s_axi_arlock || ar_in_crosses) |-> !s_axi_arready);

    a_no_pass_in_discard :
    assert property (gate_discard |-> !(pass_reg && m_axi_awvalid));

    a_open_epoch_closed_at_exit :
    assert property (disable iff ($sampled(reset_recent)) $fell(lock_active) |-> !gate_open_busy);

    a_no_commit_in_discard :
    assert property (!(epoch_commit && gate_discard));

    // Check the refusal flag that a write carries, by the AXI burst rules
    function automatic logic spec_refuse(input logic [5:0] offset, input logic [7:0] len,
                                         input logic [2:0] size, input logic [1:0] burst,
                                         input logic lock, input logic device);
        int bytes;
        int total;
        int start;
        int reach;
        bytes = 1 << size;
        total = (int'(len) + 1) * bytes;
        start = int'(offset) / bytes * bytes;
        case (burst)
            `CPO_BURST_FIXED: reach = start + bytes;
            `CPO_BURST_WRAP: reach = total;
            default: reach = start + total;
        endcase
        return reach > `CPO_LINE_BYTES || lock || (device && len != 8'd0);
    endfunction

    a_aw_refuse_flag :
    assert property (s_axi_awvalid && s_axi_awready |-> aw_in_refuse == spec_refuse(
        s_axi_awaddr[5:0],
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awlock,
        !s_axi_awcache[`CPO_CACHE_MODIFIABLE]
    ));

    a_empty_means_no_line :
    assert property (disable iff ($sampled(reset_recent)) gate_empty |-> $past(ack_ptr == tail_reg && line_valid_reg == '0));

    c_full :
    cover property (full);
    c_commit_while_draining :
    cover property (epoch_commit && to_ack != to_commit);
    c_free_held :
    cover property (to_ack != '0 && line_valid_reg[head_reg[IDX_W-1:0]]);
    c_device_aw :
    cover property (device_aw);
    c_ckpt_request :
    cover property (gate_ckpt_req && lock_active);

    // Check the one-hot tail names the tail line
    a_tail_onehot :
    assert property (tail_onehot_reg == (LINES'(1) << tail_reg[$clog2(LINES)-1:0]));

endmodule

bind cpo_gate cpo_gate_sva #(
    .LINES(LINES)
) u_gate_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awlock(s_axi_awlock),
    .s_axi_awcache(s_axi_awcache),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arlock(s_axi_arlock),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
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
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .lock_active(lock_active),
    .gate_discard(gate_discard),
    .epoch_commit(epoch_commit),
    .gate_ckpt_req(gate_ckpt_req),
    .gate_empty(gate_empty),
    .gate_open_busy(gate_open_busy),
    .pass_reg(pass_reg),
    .head_reg(head_reg),
    .commit_reg(commit_reg),
    .tail_reg(tail_reg),
    .tail_onehot_reg(tail_onehot_reg),
    .ack_ptr(ack_ptr),
    .line_valid_reg(line_valid_reg),
    .line_open_reg(line_open_reg),
    .line_unacked_reg(line_unacked_reg),
    .full(full),
    .free_go(free_go),
    .fwd_held_lines(fwd_held_lines),
    .read_held_lines(read_held_issue ? read_held_map : '0),
    .ar_in_crosses(ar_in_crosses),
    .aw_in_refuse(aw_in_refuse)
);
