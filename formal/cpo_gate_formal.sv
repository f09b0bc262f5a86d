// Gated write buffer proof

`include "cpo_defs.vh"

module cpo_gate_formal #(
    parameter int LINES = 4,
    parameter int LEN_MAX = 3,
    parameter int DISCARD_MIN = 16,
    parameter bit FAULT_WRITES = 1'b1,
    parameter bit READS_ON = 1'b1,
    parameter bit CHECK_EARLY = 1'b1,
    parameter bit CHECK_ONCE = 1'b1,
    parameter bit CHECK_READ = 1'b1,
    parameter bit CHECK_RESET = 1'b0,
    parameter bit CHECK_DATA = 1'b1,
    parameter bit COVER = 1'b0,
    parameter bit TAG_DATA = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Pair side
    input logic [`CPO_FID_W-1:0] s_axi_awid,
    input logic [`CPO_ADDR_W-1:0] s_axi_awaddr,
    input logic [`CPO_LEN_W-1:0] s_axi_awlen,
    input logic [`CPO_SIZE_W-1:0] s_axi_awsize,
    input logic [`CPO_BURST_W-1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [`CPO_CACHE_W-1:0] s_axi_awcache,
    input logic [`CPO_PROT_W-1:0] s_axi_awprot,
    input logic s_axi_awvalid,
    input logic [`CPO_DATA_W-1:0] s_axi_wdata,
    input logic [`CPO_STRB_W-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    input logic s_axi_bready,
    input logic [`CPO_FID_W-1:0] s_axi_arid,
    input logic [`CPO_ADDR_W-1:0] s_axi_araddr,
    input logic [`CPO_LEN_W-1:0] s_axi_arlen,
    input logic [`CPO_SIZE_W-1:0] s_axi_arsize,
    input logic [`CPO_BURST_W-1:0] s_axi_arburst,
    input logic s_axi_arlock,
    input logic [`CPO_CACHE_W-1:0] s_axi_arcache,
    input logic [`CPO_PROT_W-1:0] s_axi_arprot,
    input logic s_axi_arvalid,
    input logic s_axi_rready,

    // Fabric side
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [`CPO_FID_W-1:0] m_axi_bid,
    input logic [`CPO_RESP_W-1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_arready,
    input logic [`CPO_FID_W-1:0] m_axi_rid,
    input logic [`CPO_DATA_W-1:0] m_axi_rdata,
    input logic [`CPO_RESP_W-1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,

    // Control
    input logic lock_active,
    input logic gate_discard,
    input logic epoch_commit,
    input logic cfg_load,
    input logic [`CPO_WMARK_W-1:0] cfg_wmark,
    input logic [`CPO_SKEW_W-1:0] cfg_skew,
    input logic log_room,

    // Chosen byte addresses
    input logic [`CPO_ADDR_W-1:0] watch_a,
    input logic [`CPO_ADDR_W-1:0] watch_b,
    input logic pick
);

    localparam int SEQ_W = 5;
    localparam int SEQS = 1 << SEQ_W;
    localparam int SEQ_LAST = SEQS - 2;
    localparam int BURSTS = 3;
    localparam int READS = 2;
    localparam int FAB_WRITES = 3;
    localparam int FAB_READS = 2;
    localparam int COUNT_W = 5;
    localparam int BEAT_W = 4;

    // Design under proof
    wire s_axi_awready;
    wire s_axi_wready;
    wire [`CPO_FID_W-1:0] s_axi_bid;
    wire [`CPO_RESP_W-1:0] s_axi_bresp;
    wire s_axi_bvalid;
    wire s_axi_arready;
    wire [`CPO_FID_W-1:0] s_axi_rid;
    wire [`CPO_DATA_W-1:0] s_axi_rdata;
    wire [`CPO_RESP_W-1:0] s_axi_rresp;
    wire s_axi_rlast;
    wire s_axi_rvalid;
    wire [`CPO_FID_W-1:0] m_axi_awid;
    wire [`CPO_ADDR_W-1:0] m_axi_awaddr;
    wire [`CPO_LEN_W-1:0] m_axi_awlen;
    wire [`CPO_SIZE_W-1:0] m_axi_awsize;
    wire [`CPO_BURST_W-1:0] m_axi_awburst;
    wire m_axi_awlock;
    wire [`CPO_CACHE_W-1:0] m_axi_awcache;
    wire [`CPO_PROT_W-1:0] m_axi_awprot;
    wire m_axi_awvalid;
    wire [`CPO_DATA_W-1:0] m_axi_wdata;
    wire [`CPO_STRB_W-1:0] m_axi_wstrb;
    wire m_axi_wlast;
    wire m_axi_wvalid;
    wire m_axi_bready;
    wire [`CPO_FID_W-1:0] m_axi_arid;
    wire [`CPO_ADDR_W-1:0] m_axi_araddr;
    wire [`CPO_LEN_W-1:0] m_axi_arlen;
    wire [`CPO_SIZE_W-1:0] m_axi_arsize;
    wire [`CPO_BURST_W-1:0] m_axi_arburst;
    wire m_axi_arlock;
    wire [`CPO_CACHE_W-1:0] m_axi_arcache;
    wire [`CPO_PROT_W-1:0] m_axi_arprot;
    wire m_axi_arvalid;
    wire m_axi_rready;
    wire gate_ckpt_req;
    wire gate_open_busy;
    wire gate_empty;
    wire gate_write_error;
    wire gate_prot_error;

    cpo_gate #(
        .LINES(LINES)
    ) dut (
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

    // Address of beat index of a burst
    function automatic logic [`CPO_ADDR_W-1:0] beat_address(
        input logic [`CPO_ADDR_W-1:0] addr, input logic [`CPO_SIZE_W-1:0] size,
        input logic [`CPO_BURST_W-1:0] burst, input logic [`CPO_LEN_W-1:0] len,
        input logic [BEAT_W-1:0] index);
        logic [`CPO_ADDR_W-1:0] unit;
        logic [`CPO_ADDR_W-1:0] total;
        logic [`CPO_ADDR_W-1:0] aligned;
        logic [`CPO_ADDR_W-1:0] step;
        begin
            unit = {{(`CPO_ADDR_W - 1) {1'b0}}, 1'b1} << size;
            total = ({{(`CPO_ADDR_W - `CPO_LEN_W) {1'b0}}, len} + 1'b1) << size;
            aligned = addr & ~(unit - 1'b1);
            step = {{(`CPO_ADDR_W - BEAT_W) {1'b0}}, index} << size;
            if (burst == `CPO_BURST_FIXED || index == '0) beat_address = addr;
            else if (burst == `CPO_BURST_WRAP)
                beat_address = (addr & ~(total - 1'b1)) | ((addr + step) & (total - 1'b1));
            else beat_address = aligned + step;
        end
    endfunction

    // Byte lanes a beat may carry
    function automatic logic [`CPO_STRB_W-1:0] beat_lanes(
        input logic [`CPO_ADDR_W-1:0] addr, input logic [`CPO_SIZE_W-1:0] size);
        logic [4:0] bytes;
        logic [3:0] first;
        logic [3:0] base;
        logic [31:0] window;
        begin
            bytes = 5'd1 << size;
            first = addr[3:0];
            base = addr[3:0] & ~(bytes[3:0] - 4'd1);
            if (size == 3'd4) base = 4'd0;
            window = ((32'd1 << bytes) - 32'd1) << base;
            beat_lanes = window[15:0] & ~((16'd1 << first) - 16'd1);
        end
    endfunction

    // Whether a burst crosses its 64-byte line
    function automatic logic crosses_line(
        input logic [`CPO_ADDR_W-1:0] addr, input logic [`CPO_SIZE_W-1:0] size,
        input logic [`CPO_BURST_W-1:0] burst, input logic [`CPO_LEN_W-1:0] len);
        logic [15:0] total;
        logic [15:0] start;
        begin
            total = ({8'd0, len} + 16'd1) << size;
            start = {10'd0, addr[5:0]} & ~((16'd1 << size) - 16'd1);
            if (burst == `CPO_BURST_FIXED) crosses_line = 1'b0;
            else if (burst == `CPO_BURST_WRAP) crosses_line = total > 16'd64;
            else crosses_line = (start + total) > 16'd64;
        end
    endfunction

    // Legal burst under the AXI rules and the proof's sizes
    function automatic logic legal_burst(
        input logic [`CPO_ADDR_W-1:0] addr, input logic [`CPO_SIZE_W-1:0] size,
        input logic [`CPO_BURST_W-1:0] burst, input logic [`CPO_LEN_W-1:0] len);
        logic [12:0] total;
        logic [12:0] start;
        begin
            total = ({5'd0, len} + 13'd1) << size;
            start = {1'b0, addr[11:0]} & ~((13'd1 << size) - 13'd1);
            legal_burst = (size <= 3'd4) && (burst != 2'b11) && (len <= LEN_MAX);
            if (burst == `CPO_BURST_WRAP)
                legal_burst = legal_burst && ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) ||
                    (len == 8'd15)) && ((addr & ((40'd1 << size) - 40'd1)) == 40'd0);
            if (burst == `CPO_BURST_INCR) legal_burst = legal_burst && ((start + total) <= 13'd4096);
        end
    endfunction

    // Reset in the first cycle only
    logic started = 1'b0;

    always @(posedge clk) started <= 1'b1;

    always @(*) begin
        if (!started) assume (!rst_n);
        else if (!CHECK_RESET) assume (rst_n);
    end

    wire live = started && rst_n;

    // Settings and chosen addresses hold still
    logic [`CPO_WMARK_W-1:0] cfg_wmark_q;
    logic [`CPO_SKEW_W-1:0] cfg_skew_q;
    logic [`CPO_ADDR_W-1:0] watch_a_q;
    logic [`CPO_ADDR_W-1:0] watch_b_q;

    always @(posedge clk) begin
        cfg_wmark_q <= cfg_wmark;
        cfg_skew_q <= cfg_skew;
        watch_a_q <= watch_a;
        watch_b_q <= watch_b;
    end

    always @(*) begin
        assume (cfg_wmark >= `CPO_WMARK_MIN && cfg_wmark <= `CPO_WMARK_MAX);
        assume (cfg_skew >= 5'd1 && cfg_skew <= 5'd3);
        if (started) begin
            assume (cfg_wmark == cfg_wmark_q);
            assume (cfg_skew == cfg_skew_q);
            assume (watch_a == watch_a_q);
            assume (watch_b == watch_b_q);
        end
    end

    wire [3:0] lane_a = watch_a[3:0];
    wire [3:0] lane_b = watch_b[3:0];

    // Handshakes
    wire aw_go = s_axi_awvalid && s_axi_awready;
    wire w_go = s_axi_wvalid && s_axi_wready;
    wire b_go = s_axi_bvalid && s_axi_bready;
    wire ar_go = s_axi_arvalid && s_axi_arready;
    wire r_go = s_axi_rvalid && s_axi_rready;
    wire f_aw_go = m_axi_awvalid && m_axi_awready;
    wire f_w_go = m_axi_wvalid && m_axi_wready;
    wire f_b_go = m_axi_bvalid && m_axi_bready;
    wire f_ar_go = m_axi_arvalid && m_axi_arready;
    wire f_r_go = m_axi_rvalid && m_axi_rready;

    // Pair-side valid held and payload stable until taken
    logic aw_wait_q;
    logic w_wait_q;
    logic b_wait_q;
    logic ar_wait_q;
    logic r_wait_q;
    logic [`CPO_FID_W+`CPO_ADDR_W+`CPO_LEN_W+`CPO_SIZE_W+`CPO_BURST_W+1+`CPO_CACHE_W+`CPO_PROT_W-1:0]
        aw_q;
    logic [`CPO_DATA_W+`CPO_STRB_W:0] w_q;
    logic [`CPO_FID_W+`CPO_ADDR_W+`CPO_LEN_W+`CPO_SIZE_W+`CPO_BURST_W+1+`CPO_CACHE_W+`CPO_PROT_W-1:0]
        ar_q;
    logic [`CPO_FID_W+`CPO_RESP_W-1:0] b_q;
    logic [`CPO_FID_W+`CPO_DATA_W+`CPO_RESP_W:0] r_q;
    wire [$bits(aw_q)-1:0] aw_now = {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize,
        s_axi_awburst, s_axi_awlock, s_axi_awcache, s_axi_awprot};
    wire [$bits(ar_q)-1:0] ar_now = {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize,
        s_axi_arburst, s_axi_arlock, s_axi_arcache, s_axi_arprot};

    always @(posedge clk) begin
        aw_wait_q <= rst_n && s_axi_awvalid && !s_axi_awready;
        w_wait_q <= rst_n && s_axi_wvalid && !s_axi_wready;
        ar_wait_q <= rst_n && s_axi_arvalid && !s_axi_arready;
        b_wait_q <= rst_n && m_axi_bvalid && !m_axi_bready;
        r_wait_q <= rst_n && m_axi_rvalid && !m_axi_rready;
        aw_q <= aw_now;
        w_q <= {s_axi_wdata, s_axi_wstrb, s_axi_wlast};
        ar_q <= ar_now;
        b_q <= {m_axi_bid, m_axi_bresp};
        r_q <= {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};
    end

    always @(*) begin
        if (!rst_n) begin
            assume (!s_axi_awvalid && !s_axi_wvalid && !s_axi_arvalid);
            assume (!m_axi_bvalid && !m_axi_rvalid);
        end
        if (aw_wait_q) assume (s_axi_awvalid && aw_now == aw_q);
        if (w_wait_q) assume (s_axi_wvalid && {s_axi_wdata, s_axi_wstrb, s_axi_wlast} == w_q);
        if (ar_wait_q) assume (s_axi_arvalid && ar_now == ar_q);
        if (b_wait_q) assume (m_axi_bvalid && {m_axi_bid, m_axi_bresp} == b_q);
        if (r_wait_q) assume (m_axi_rvalid && {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} == r_q);
    end

    // Two IDs and legal bursts
    always @(*) begin
        if (!READS_ON) assume (!s_axi_arvalid);
        if (s_axi_awvalid) begin
            assume (s_axi_awid[`CPO_FID_W-1:1] == '0);
            assume (legal_burst(s_axi_awaddr, s_axi_awsize, s_axi_awburst, s_axi_awlen));
        end
        if (s_axi_arvalid) begin
            assume (s_axi_arid[`CPO_FID_W-1:1] == '0);
            assume (legal_burst(s_axi_araddr, s_axi_arsize, s_axi_arburst, s_axi_arlen));
        end
    end

    // Write sequence numbers
    logic [SEQ_W-1:0] seq_count;
    wire [SEQ_W-1:0] seq_next = seq_count + 1'b1;

    // Write bursts taken on the pair side, oldest first
    typedef struct packed {
        logic valid;
        logic [`CPO_FID_W-1:0] id;
        logic [`CPO_ADDR_W-1:0] addr;
        logic [`CPO_LEN_W-1:0] len;
        logic [`CPO_SIZE_W-1:0] size;
        logic [`CPO_BURST_W-1:0] burst;
        logic [`CPO_CACHE_W-1:0] cache;
        logic [`CPO_PROT_W-1:0] prot;
        logic lock;
        logic [BEAT_W-1:0] beats;
        logic [SEQ_W-1:0] first;
    } burst_t;

    burst_t [BURSTS-1:0] bu;
    burst_t [BURSTS-1:0] bu_next;
    burst_t presented;
    logic [BEAT_W-1:0] ahead_beats;
    logic [SEQ_W-1:0] ahead_first;

    always @(*) begin
        presented.valid = 1'b1;
        presented.id = s_axi_awid;
        presented.addr = s_axi_awaddr;
        presented.len = s_axi_awlen;
        presented.size = s_axi_awsize;
        presented.burst = s_axi_awburst;
        presented.cache = s_axi_awcache;
        presented.prot = s_axi_awprot;
        presented.lock = s_axi_awlock;
        presented.beats = ahead_beats;
        presented.first = ahead_first;
    end

    // Find the burst that takes the next W beat
    logic w_in_list;
    logic [$clog2(BURSTS)-1:0] w_index;
    logic [BURSTS-1:0] bu_open;
    logic [$clog2(BURSTS+1)-1:0] bu_count;

    always @(*) begin
        w_in_list = 1'b0;
        w_index = '0;
        bu_count = '0;
        for (int i = BURSTS - 1; i >= 0; i--) begin
            bu_open[i] = bu[i].valid && (bu[i].beats <= bu[i].len[BEAT_W-1:0]);
            if (bu_open[i]) begin
                w_in_list = 1'b1;
                w_index = i[$clog2(BURSTS)-1:0];
            end
        end
        for (int i = 0; i < BURSTS; i++) bu_count = bu_count + bu[i].valid;
    end

    wire burst_t w_target = w_in_list ? bu[w_index] : presented;
    wire [`CPO_ADDR_W-1:0] w_beat_addr = beat_address(w_target.addr, w_target.size,
        w_target.burst, w_target.len, w_target.beats);
    wire [`CPO_STRB_W-1:0] w_lanes = beat_lanes(w_beat_addr, w_target.size);
    wire w_hits_a = (w_beat_addr[`CPO_ADDR_W-1:4] == watch_a[`CPO_ADDR_W-1:4]) && s_axi_wstrb[lane_a];
    wire w_hits_b = (w_beat_addr[`CPO_ADDR_W-1:4] == watch_b[`CPO_ADDR_W-1:4]) && s_axi_wstrb[lane_b];
    wire ahead_full = !w_in_list && (ahead_beats > s_axi_awlen[BEAT_W-1:0]);
    wire w_device = !w_target.cache[`CPO_CACHE_MODIFIABLE];
    wire w_refused = crosses_line(w_target.addr, w_target.size, w_target.burst, w_target.len) ||
        w_target.lock || (w_device && (w_target.len != '0));

    // Every byte of a beat carries its sequence number, or with TAG_DATA a 1 for one chosen beat
    // and 0 for the others, which the read proof uses to stay within its time.
    // The gate never looks at data values, so one number per beat costs no coverage of the
    // merge and drain paths and keeps the arrays small for the solver.
    logic chosen_taken;
    logic [SEQ_W-1:0] chosen_seq;
    wire tag_now = pick && !chosen_taken;
    wire [`CPO_DATA_W-1:0] data_pattern = TAG_DATA ? {`CPO_STRB_W{7'd0, tag_now}} :
        {`CPO_STRB_W{{(8 - SEQ_W) {1'b0}}, seq_next}};

    always @(posedge clk) begin
        if (!rst_n) begin
            chosen_taken <= 1'b0;
            chosen_seq <= '0;
        end else if (w_go && tag_now) begin
            chosen_taken <= 1'b1;
            chosen_seq <= seq_next;
        end
    end

    // W beats follow AW order, carry the burst's length and strobe only their own lanes
    always @(*) begin
        if (s_axi_wvalid) begin
            assume (w_in_list || (s_axi_awvalid && !ahead_full));
            assume (s_axi_wlast == (w_target.beats == w_target.len[BEAT_W-1:0]));
            assume ((s_axi_wstrb & ~w_lanes) == '0);
            assume (s_axi_wdata == data_pattern);
            assume (seq_count < SEQ_LAST);
        end
        if (s_axi_awvalid) assume (bu_count < BURSTS);
    end

    // Answer a write response
    logic b_found;
    logic [$clog2(BURSTS)-1:0] b_index;

    always @(*) begin
        b_found = 1'b0;
        b_index = '0;
        for (int i = BURSTS - 1; i >= 0; i--) begin
            if (bu[i].valid && !bu_open[i] && (bu[i].id == s_axi_bid)) begin
                b_found = 1'b1;
                b_index = i[$clog2(BURSTS)-1:0];
            end
        end
    end

    // Step the burst list: count the beat, append the AW, drop the answered burst
    always @(*) begin
        for (int i = 0; i < BURSTS; i++) bu_next[i] = bu[i];
        if (w_go && w_in_list) begin
            if (bu[w_index].beats == '0) bu_next[w_index].first = seq_next;
            bu_next[w_index].beats = bu[w_index].beats + 1'b1;
        end
        if (aw_go) begin
            for (int i = 0; i < BURSTS; i++) begin
                if (i == bu_count) begin
                    bu_next[i] = presented;
                    if (w_go && !w_in_list) begin
                        if (ahead_beats == '0) bu_next[i].first = seq_next;
                        bu_next[i].beats = ahead_beats + 1'b1;
                    end
                end
            end
        end
        if (b_go && b_found) begin
            for (int i = 0; i < BURSTS - 1; i++) if (i >= b_index) bu_next[i] = bu_next[i+1];
            bu_next[BURSTS-1].valid = 1'b0;
        end
    end

    // Per-write facts, indexed by sequence number
    logic [SEQS-1:0] writes_a;
    logic [SEQS-1:0] writes_b;
    logic [SEQS-1:0] gated;
    logic [SEQS-1:0] passed;
    logic [SEQS-1:0] dead;
    logic [SEQS-1:0] refused;
    logic [SEQS-1:0] answered;
    logic [SEQ_W-1:0] commit_mark;
    logic [SEQ_W-1:0] epoch_mark;
    logic discard_q;
    logic lock_q;
    wire discard_rise = gate_discard && !discard_q;

    // Open epoch as the gate must see it
    logic young_valid;
    logic young_device;
    logic [`CPO_TAG_W-1:0] young_tag;
    logic [`CPO_PROT_W-1:0] young_prot;
    logic [`CPO_CACHE_W-1:0] young_cache;
    logic [COUNT_W-1:0] line_count;
    logic [COUNT_W-1:0] committed_lines;
    logic [SEQS-1:0][`CPO_TAG_W-1:0] line_tag;
    wire [COUNT_W-1:0] open_lines = line_count - committed_lines;
    wire w_gated = lock_active && !gate_discard;
    wire w_stores = w_gated && !w_refused;
    wire w_merges = young_valid && !young_device && !w_device &&
        (young_tag == w_target.addr[`CPO_ADDR_W-1:6]) && (young_prot == w_target.prot) &&
        (young_cache == w_target.cache);

    // Pass-through writes still to reach the fabric
    logic [COUNT_W-1:0] pass_pending;
    wire aw_passes = !lock_active && !gate_discard;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int i = 0; i < BURSTS; i++) bu[i] <= '0;
            ahead_beats <= '0;
            ahead_first <= '0;
            seq_count <= '0;
            writes_a <= '0;
            writes_b <= '0;
            gated <= '0;
            passed <= '0;
            dead <= '0;
            refused <= '0;
            answered <= '0;
            commit_mark <= '0;
            epoch_mark <= '0;
            discard_q <= 1'b0;
            lock_q <= 1'b0;
            young_valid <= 1'b0;
            young_device <= 1'b0;
            young_tag <= '0;
            young_prot <= '0;
            young_cache <= '0;
            line_count <= '0;
            committed_lines <= '0;
            pass_pending <= '0;
        end else begin
            discard_q <= gate_discard;
            lock_q <= lock_active;
            for (int i = 0; i < BURSTS; i++) bu[i] <= bu_next[i];

            // Number and classify each beat
            if (w_go) begin
                seq_count <= seq_next;
                writes_a[seq_next] <= w_hits_a;
                writes_b[seq_next] <= w_hits_b;
                gated[seq_next] <= w_gated;
                passed[seq_next] <= aw_passes;
                dead[seq_next] <= gate_discard;
                refused[seq_next] <= w_gated && w_refused;
                if (w_stores && !w_merges) begin
                    young_valid <= 1'b1;
                    young_device <= w_device;
                    young_tag <= w_target.addr[`CPO_ADDR_W-1:6];
                    young_prot <= w_target.prot;
                    young_cache <= w_target.cache;
                    line_tag[line_count] <= w_target.addr[`CPO_ADDR_W-1:6];
                    line_count <= line_count + 1'b1;
                end
            end

            // Keep beats taken ahead of their AW
            if (aw_go) begin
                ahead_beats <= '0;
            end else if (w_go && !w_in_list) begin
                if (ahead_beats == '0) ahead_first <= seq_next;
                ahead_beats <= ahead_beats + 1'b1;
            end

            // Count pass-through AWs until the fabric takes them
            pass_pending <= pass_pending + ((aw_go && aw_passes) ? 1'b1 : 1'b0) -
                ((f_aw_go && (pass_pending != '0)) ? 1'b1 : 1'b0);

            // Mark the beats of an answered burst
            if (b_go && b_found) begin
                for (int s = 1; s < SEQS; s++) begin
                    if ((s >= bu[b_index].first) && (s <= bu[b_index].first + bu[b_index].len))
                        answered[s] <= 1'b1;
                end
            end

            // Commit or discard the open epoch
            if (epoch_commit && !gate_discard) begin
                commit_mark <= seq_count;
                epoch_mark <= seq_count;
                committed_lines <= line_count;
                young_valid <= 1'b0;
            end
            if (lock_active && !lock_q) epoch_mark <= seq_count;
            if (discard_rise) begin
                for (int s = 1; s < SEQS; s++) begin
                    if ((s > epoch_mark) && (s <= seq_count)) dead[s] <= 1'b1;
                end
                line_count <= committed_lines;
                young_valid <= 1'b0;
            end
            if (!gate_discard && discard_q) epoch_mark <= seq_count;
        end
    end

    wire [SEQS-1:0] alive = ~dead & ~refused & (gated | passed);
    wire [SEQS-1:0] commit_upto = (SEQS'(1) << (commit_mark + 1'b1)) - 1'b1;
    wire [SEQS-1:0] committed = alive & gated & commit_upto;

    // Youngest write in a set
    function automatic logic [SEQ_W-1:0] youngest(input logic [SEQS-1:0] set);
        begin
            youngest = '0;
            for (int s = 1; s < SEQS; s++) if (set[s]) youngest = s[SEQ_W-1:0];
        end
    endfunction

    // Fabric writes, oldest first
    typedef struct packed {
        logic valid;
        logic [`CPO_FID_W-1:0] id;
        logic [`CPO_ADDR_W-1:0] addr;
        logic [`CPO_LEN_W-1:0] len;
        logic [`CPO_SIZE_W-1:0] size;
        logic [`CPO_BURST_W-1:0] burst;
        logic [BEAT_W-1:0] beats;
        logic gated;
        logic has_a;
        logic has_b;
        logic [SEQ_W-1:0] value_a;
        logic [SEQ_W-1:0] value_b;
    } fab_write_t;

    fab_write_t [FAB_WRITES-1:0] fw;
    fab_write_t [FAB_WRITES-1:0] fw_next;
    logic [COUNT_W-1:0] aw_out;
    logic [COUNT_W-1:0] b_out;
    logic [SEQ_W-1:0] mem_a;
    logic [SEQ_W-1:0] mem_b;
    logic [SEQ_W-1:0] last_a;
    logic [SEQ_W-1:0] last_b;
    logic fw_in_list;
    logic [$clog2(FAB_WRITES)-1:0] fw_index;
    logic [$clog2(FAB_WRITES+1)-1:0] fw_count;

    always @(*) begin
        fw_in_list = 1'b0;
        fw_index = '0;
        fw_count = '0;
        for (int i = FAB_WRITES - 1; i >= 0; i--) begin
            if (fw[i].valid && (fw[i].beats <= fw[i].len[BEAT_W-1:0])) begin
                fw_in_list = 1'b1;
                fw_index = i[$clog2(FAB_WRITES)-1:0];
            end
        end
        for (int i = 0; i < FAB_WRITES; i++) fw_count = fw_count + fw[i].valid;
    end

    wire fab_write_t fw_target = fw[fw_index];
    wire [`CPO_ADDR_W-1:0] fw_beat_addr = beat_address(fw_target.addr, fw_target.size,
        fw_target.burst, fw_target.len, fw_target.beats);
    wire fw_hits_a = (fw_beat_addr[`CPO_ADDR_W-1:4] == watch_a[`CPO_ADDR_W-1:4]) && m_axi_wstrb[lane_a];
    wire fw_hits_b = (fw_beat_addr[`CPO_ADDR_W-1:4] == watch_b[`CPO_ADDR_W-1:4]) && m_axi_wstrb[lane_b];
    wire [SEQ_W-1:0] fw_value_a = m_axi_wdata[lane_a*8+:SEQ_W];
    wire [SEQ_W-1:0] fw_value_b = m_axi_wdata[lane_b*8+:SEQ_W];
    wire fw_head_done = fw[0].valid && (fw[0].beats > fw[0].len[BEAT_W-1:0]);
    wire f_aw_gated = (pass_pending == '0);

    // The fabric takes W after its AW and answers in AW order
    always @(*) begin
        if (m_axi_awready) assume (fw_count < FAB_WRITES);
        if (m_axi_wready) assume (fw_in_list);
        if (m_axi_bvalid) assume (fw_head_done && (m_axi_bid == fw[0].id));
    end

    // Step the fabric write list
    always @(*) begin
        for (int i = 0; i < FAB_WRITES; i++) fw_next[i] = fw[i];
        if (f_w_go) begin
            fw_next[fw_index].beats = fw_target.beats + 1'b1;
            if (fw_hits_a) begin
                fw_next[fw_index].has_a = 1'b1;
                fw_next[fw_index].value_a = fw_value_a;
            end
            if (fw_hits_b) begin
                fw_next[fw_index].has_b = 1'b1;
                fw_next[fw_index].value_b = fw_value_b;
            end
        end
        if (f_aw_go) begin
            for (int i = 0; i < FAB_WRITES; i++) begin
                if (i == fw_count) begin
                    fw_next[i] = '0;
                    fw_next[i].valid = 1'b1;
                    fw_next[i].id = m_axi_awid;
                    fw_next[i].addr = m_axi_awaddr;
                    fw_next[i].len = m_axi_awlen;
                    fw_next[i].size = m_axi_awsize;
                    fw_next[i].burst = m_axi_awburst;
                    fw_next[i].gated = f_aw_gated;
                end
            end
        end
        if (f_b_go) begin
            for (int i = 0; i < FAB_WRITES - 1; i++) fw_next[i] = fw_next[i+1];
            fw_next[FAB_WRITES-1].valid = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int i = 0; i < FAB_WRITES; i++) fw[i] <= '0;
            aw_out <= '0;
            b_out <= '0;
            mem_a <= '0;
            mem_b <= '0;
            last_a <= '0;
            last_b <= '0;
        end else begin
            for (int i = 0; i < FAB_WRITES; i++) fw[i] <= fw_next[i];
            if (f_aw_go && f_aw_gated) aw_out <= aw_out + 1'b1;
            if (f_w_go && fw_target.gated && fw_hits_a) last_a <= fw_value_a;
            if (f_w_go && fw_target.gated && fw_hits_b) last_b <= fw_value_b;
            if (f_b_go) begin
                if (fw[0].has_a) mem_a <= fw[0].value_a;
                if (fw[0].has_b) mem_b <= fw[0].value_b;
                if (fw[0].gated) b_out <= b_out + 1'b1;
            end
        end
    end

    // Youngest committed write to each chosen byte before a given write
    wire [SEQS-1:0] committed_a = committed & writes_a;
    wire [SEQS-1:0] committed_b = committed & writes_b;
    wire [SEQS-1:0] older_than_b = (SEQS'(1) << fw[0].value_b) - 1'b1;
    wire [SEQS-1:0] older_than_a = (SEQS'(1) << fw[0].value_a) - 1'b1;
    wire [SEQ_W-1:0] mem_a_after = fw[0].has_a ? fw[0].value_a : mem_a;
    wire [SEQ_W-1:0] mem_b_after = fw[0].has_b ? fw[0].value_b : mem_b;

    // Nothing uncommitted reaches the fabric
    always @(*) begin
        if (CHECK_EARLY && live) begin
            if (f_aw_go && f_aw_gated) assert (aw_out < committed_lines);
            if (aw_go && !lock_active && !gate_discard)
                assert ((aw_out == committed_lines) && (b_out == aw_out));
            if (CHECK_DATA && !TAG_DATA && f_w_go && fw_hits_a)
                assert (writes_a[fw_value_a] && (fw_target.gated ? committed[fw_value_a] : alive[fw_value_a]));
            if (CHECK_DATA && !TAG_DATA && f_w_go && fw_hits_b)
                assert (writes_b[fw_value_b] && (fw_target.gated ? committed[fw_value_b] : alive[fw_value_b]));

        end
    end

    // Committed writes leave once and in order
    always @(*) begin
        if (CHECK_ONCE && live) begin
            if (f_aw_go && f_aw_gated) assert (m_axi_awaddr[`CPO_ADDR_W-1:6] == line_tag[aw_out]);
            if (gate_empty) begin
                assert (aw_out == committed_lines);
                assert (b_out == aw_out);
            end
            if (CHECK_DATA && !TAG_DATA) begin
                if (f_w_go && fw_target.gated && fw_hits_a) assert (fw_value_a > last_a);
                if (f_w_go && fw_target.gated && fw_hits_b) assert (fw_value_b > last_b);
                if (f_b_go && fw[0].gated && fw[0].has_b)
                    assert (mem_a_after >= youngest(committed_a & older_than_b));
                if (f_b_go && fw[0].gated && fw[0].has_a)
                    assert (mem_b_after >= youngest(committed_b & older_than_a));
                if (gate_empty) begin
                    assert (last_a == youngest(committed_a));
                    assert (last_b == youngest(committed_b));
                end
            end
        end
    end

    // Reads on the pair side, oldest first
    typedef struct packed {
        logic valid;
        logic [`CPO_FID_W-1:0] id;
        logic [`CPO_ADDR_W-1:0] addr;
        logic [`CPO_LEN_W-1:0] len;
        logic [`CPO_SIZE_W-1:0] size;
        logic [`CPO_BURST_W-1:0] burst;
        logic [BEAT_W-1:0] beat;
        logic [SEQ_W-1:0] value;
        logic check;
        logic device;
    } read_t;

    read_t [READS-1:0] rd;
    read_t [READS-1:0] rd_next;
    read_t [FAB_READS-1:0] fr;
    read_t [FAB_READS-1:0] fr_next;
    logic rd_found;
    logic [$clog2(READS)-1:0] rd_index;
    logic [$clog2(READS+1)-1:0] rd_count;
    logic fr_found;
    logic [$clog2(FAB_READS)-1:0] fr_index;
    logic [$clog2(FAB_READS+1)-1:0] fr_count;
    wire [SEQ_W-1:0] floor_a = youngest(answered & alive & writes_a);

    always @(*) begin
        rd_found = 1'b0;
        rd_index = '0;
        rd_count = '0;
        for (int i = READS - 1; i >= 0; i--) begin
            if (rd[i].valid && (rd[i].id == s_axi_rid)) begin
                rd_found = 1'b1;
                rd_index = i[$clog2(READS)-1:0];
            end
        end
        for (int i = 0; i < READS; i++) rd_count = rd_count + rd[i].valid;
        fr_found = 1'b0;
        fr_index = '0;
        fr_count = '0;
        for (int i = FAB_READS - 1; i >= 0; i--) begin
            if (fr[i].valid && (fr[i].id == m_axi_rid)) begin
                fr_found = 1'b1;
                fr_index = i[$clog2(FAB_READS)-1:0];
            end
        end
        for (int i = 0; i < FAB_READS; i++) fr_count = fr_count + fr[i].valid;
    end

    wire read_t r_target = rd[rd_index];
    wire [`CPO_ADDR_W-1:0] r_beat_addr = beat_address(r_target.addr, r_target.size,
        r_target.burst, r_target.len, r_target.beat);
    wire [`CPO_STRB_W-1:0] r_lanes = beat_lanes(r_beat_addr, r_target.size);
    wire r_hits_a = (r_beat_addr[`CPO_ADDR_W-1:4] == watch_a[`CPO_ADDR_W-1:4]) && r_lanes[lane_a];
    wire [SEQ_W-1:0] r_value = s_axi_rdata[lane_a*8+:SEQ_W];
    wire r_upper_zero = s_axi_rdata[lane_a*8+SEQ_W+:(8-SEQ_W)] == '0;
    wire r_last_beat = r_target.beat == r_target.len[BEAT_W-1:0];
    wire read_t f_target = fr[fr_index];
    wire [`CPO_ADDR_W-1:0] fr_beat_addr = beat_address(f_target.addr, f_target.size,
        f_target.burst, f_target.len, f_target.beat);

    // The fabric answers its own reads in order per ID with the sampled byte
    always @(*) begin
        if (s_axi_arvalid) assume (rd_count < READS);
        if (m_axi_arready) assume (fr_count < FAB_READS);
        if (m_axi_rvalid) begin
            assume (fr_found);
            assume (m_axi_rlast == (f_target.beat == f_target.len[BEAT_W-1:0]));
            assume (m_axi_rresp == `CPO_RESP_OKAY);
            if (fr_beat_addr[`CPO_ADDR_W-1:4] == watch_a[`CPO_ADDR_W-1:4])
                assume (m_axi_rdata == {`CPO_STRB_W{{(8 - SEQ_W) {1'b0}}, f_target.value}});
            else assume (m_axi_rdata == '0);
        end
    end

    // Device accesses go one at a time, and no read reuses the ID of a device read
    logic device_busy;
    logic device_read_id_busy;

    always @(*) begin
        device_busy = 1'b0;
        device_read_id_busy = 1'b0;
        for (int i = 0; i < BURSTS; i++)
            if (bu[i].valid && !bu[i].cache[`CPO_CACHE_MODIFIABLE]) device_busy = 1'b1;
        for (int i = 0; i < READS; i++) begin
            if (rd[i].valid && rd[i].device) begin
                device_busy = 1'b1;
                if (rd[i].id == s_axi_arid) device_read_id_busy = 1'b1;
            end
        end
        if (s_axi_arvalid && !ar_wait_q) begin
            assume (!device_read_id_busy);
            if (!s_axi_arcache[`CPO_CACHE_MODIFIABLE]) assume (!device_busy);
        end
        if (s_axi_awvalid && !aw_wait_q && !s_axi_awcache[`CPO_CACHE_MODIFIABLE]) assume (!device_busy);
    end

    // Step both read lists
    always @(*) begin
        for (int i = 0; i < READS; i++) begin
            rd_next[i] = rd[i];
            if (discard_rise) rd_next[i].check = 1'b0;
        end
        if (r_go && rd_found) rd_next[rd_index].beat = r_target.beat + 1'b1;
        if (ar_go) begin
            for (int i = 0; i < READS; i++) begin
                if (i == rd_count) begin
                    rd_next[i].valid = 1'b1;
                    rd_next[i].id = s_axi_arid;
                    rd_next[i].addr = s_axi_araddr;
                    rd_next[i].len = s_axi_arlen;
                    rd_next[i].size = s_axi_arsize;
                    rd_next[i].burst = s_axi_arburst;
                    rd_next[i].beat = '0;
                    rd_next[i].value = floor_a;
                    rd_next[i].check = !gate_discard;
                    rd_next[i].device = !s_axi_arcache[`CPO_CACHE_MODIFIABLE];
                end
            end
        end
        if (r_go && rd_found && s_axi_rlast) begin
            for (int i = 0; i < READS - 1; i++) if (i >= rd_index) rd_next[i] = rd_next[i+1];
            rd_next[READS-1].valid = 1'b0;
        end
        for (int i = 0; i < FAB_READS; i++) fr_next[i] = fr[i];
        if (f_r_go) fr_next[fr_index].beat = f_target.beat + 1'b1;
        if (f_ar_go) begin
            for (int i = 0; i < FAB_READS; i++) begin
                if (i == fr_count) begin
                    fr_next[i] = '0;
                    fr_next[i].valid = 1'b1;
                    fr_next[i].id = m_axi_arid;
                    fr_next[i].addr = m_axi_araddr;
                    fr_next[i].len = m_axi_arlen;
                    fr_next[i].size = m_axi_arsize;
                    fr_next[i].burst = m_axi_arburst;
                    fr_next[i].value = mem_a;
                end
            end
        end
        if (f_r_go && m_axi_rlast) begin
            for (int i = 0; i < FAB_READS - 1; i++) if (i >= fr_index) fr_next[i] = fr_next[i+1];
            fr_next[FAB_READS-1].valid = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int i = 0; i < READS; i++) rd[i] <= '0;
            for (int i = 0; i < FAB_READS; i++) fr[i] <= '0;
        end else begin
            for (int i = 0; i < READS; i++) rd[i] <= rd_next[i];
            for (int i = 0; i < FAB_READS; i++) fr[i] <= fr_next[i];
        end
    end

    // Pair side idle, for commits, releases and discard ends
    wire reads_idle = !s_axi_arvalid && (rd_count == '0);
    wire writes_idle = !s_axi_awvalid && !s_axi_wvalid && (bu_count == '0) && (ahead_beats == '0);
    logic [4:0] discard_age;

    always @(posedge clk) begin
        if (!rst_n || !gate_discard) discard_age <= '0;
        else if (discard_age != 5'd31) discard_age <= discard_age + 1'b1;
    end

    // Sequencer and checkpoint rules
    always @(*) begin
        if (!rst_n) assume (!lock_active && !gate_discard && !epoch_commit && !cfg_load);
        if (epoch_commit) assume (lock_active && !gate_discard && writes_idle);
        if (lock_active && !lock_q) assume (writes_idle && reads_idle && !gate_discard);
        if (!lock_active && lock_q) assume (gate_discard || (writes_idle && open_lines == '0));
        if (gate_discard && !discard_q) assume (lock_active);
        if (!gate_discard && discard_q) assume (writes_idle && reads_idle && discard_age >= DISCARD_MIN - 1);
        if (cfg_load) assume (!lock_active);
        if (!FAULT_WRITES && !lock_active && gate_discard) assume (!s_axi_awvalid && !s_axi_wvalid);
    end

    // Reads return the youngest bytes
    always @(*) begin
        if (CHECK_READ && live) begin
            if (s_axi_bvalid) assert (b_found);
            if (s_axi_rvalid) assert (rd_found);
            if (s_axi_rvalid && rd_found) assert (s_axi_rlast == r_last_beat);
            if (TAG_DATA && r_go && rd_found && r_target.check && r_hits_a && (s_axi_rresp == `CPO_RESP_OKAY)) begin
                if (r_value != '0)
                    assert (chosen_taken && writes_a[chosen_seq] && alive[chosen_seq] &&
                        (chosen_seq >= r_target.value));
                if (chosen_taken && (r_target.value == chosen_seq) && (youngest(alive & writes_a) == chosen_seq))
                    assert (r_value == 1);
            end
            if (!TAG_DATA && r_go && rd_found && r_target.check && r_hits_a && (s_axi_rresp == `CPO_RESP_OKAY)) begin
                assert (r_upper_zero);
                assert ((r_value == '0) ? (r_target.value == '0) :
                    ((r_value >= r_target.value) && (r_value <= seq_count) && writes_a[r_value] &&
                     alive[r_value]));
            end
        end
    end

    // Outputs quiet from the first reset edge until reset ends, ports open in cycle 1
    // The control inputs stay low in cycles 0 and 1, as the sequencer leaves reset that way.
    logic rst_q = 1'b1;
    logic rst_qq = 1'b1;

    always @(posedge clk) begin
        rst_q <= rst_n;
        rst_qq <= rst_q;
    end

    always @(*) begin
        if (CHECK_RESET && (!rst_q || !rst_qq))
            assume (!lock_active && !gate_discard && !epoch_commit && !cfg_load);
        if (CHECK_RESET && !rst_q) begin
            assert (!s_axi_awready && !s_axi_wready && !s_axi_arready);
            assert (!s_axi_bvalid && !s_axi_rvalid);
            assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);
            assert (!m_axi_bready && !m_axi_rready);
        end
        if (CHECK_RESET && rst_q && !rst_qq) begin
            assert (s_axi_awready && s_axi_wready && s_axi_arready);
            assert (m_axi_bready && m_axi_rready);
        end
    end

    // Scenarios the bounded runs must reach
    always @(*) begin
        if (COVER && live && !TAG_DATA) begin
            cover (epoch_commit && (open_lines != '0));
            cover (f_aw_go && f_aw_gated);
            cover (f_w_go && fw_target.gated && fw_hits_a);
            cover (f_b_go && fw[0].gated);
            cover (gate_empty && (b_out != '0));
            cover (discard_rise && (open_lines != '0));
            cover (f_aw_go && !f_aw_gated);
        end
        if (COVER && live && TAG_DATA)
            cover (r_go && rd_found && r_target.check && r_hits_a && (r_value != '0) && lock_active);
    end

endmodule
