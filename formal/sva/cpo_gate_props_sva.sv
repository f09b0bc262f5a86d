// Gated write buffer epoch checks

`include "cpo_defs.vh"

module cpo_gate_props_sva #(
    parameter int LINES = `CPO_LINES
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
    input logic s_axi_awready,
    input logic [`CPO_DATA_W-1:0] s_axi_wdata,
    input logic [`CPO_STRB_W-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic [`CPO_FID_W-1:0] s_axi_bid,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [`CPO_FID_W-1:0] s_axi_arid,
    input logic [`CPO_ADDR_W-1:0] s_axi_araddr,
    input logic [`CPO_LEN_W-1:0] s_axi_arlen,
    input logic [`CPO_SIZE_W-1:0] s_axi_arsize,
    input logic [`CPO_BURST_W-1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [`CPO_FID_W-1:0] s_axi_rid,
    input logic [`CPO_DATA_W-1:0] s_axi_rdata,
    input logic [`CPO_RESP_W-1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,

    // Fabric side
    input logic [`CPO_ADDR_W-1:0] m_axi_awaddr,
    input logic [`CPO_LEN_W-1:0] m_axi_awlen,
    input logic [`CPO_SIZE_W-1:0] m_axi_awsize,
    input logic [`CPO_BURST_W-1:0] m_axi_awburst,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`CPO_DATA_W-1:0] m_axi_wdata,
    input logic [`CPO_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,

    // Control
    input logic lock_active,
    input logic gate_discard,
    input logic epoch_commit,
    input logic gate_empty
);

    // One burst on the pair side
    typedef struct {
        logic [`CPO_FID_W-1:0] id;
        logic [`CPO_ADDR_W-1:0] addr;
        int len;
        logic [`CPO_SIZE_W-1:0] size;
        logic [`CPO_BURST_W-1:0] burst;
        logic [`CPO_CACHE_W-1:0] cache;
        logic [`CPO_PROT_W-1:0] prot;
        logic lock;
        int beats;
        int first;
    } burst_t;

    // One fabric write
    typedef struct {
        logic [`CPO_ADDR_W-1:0] addr;
        int len;
        logic [`CPO_SIZE_W-1:0] size;
        logic [`CPO_BURST_W-1:0] burst;
        int beats;
        logic gated;
        logic has_value;
        logic [7:0] value;
    } fab_write_t;

    // One read on the pair side
    typedef struct {
        logic [`CPO_FID_W-1:0] id;
        logic [`CPO_ADDR_W-1:0] addr;
        int len;
        logic [`CPO_SIZE_W-1:0] size;
        logic [`CPO_BURST_W-1:0] burst;
        int beat;
        int floor;
        logic check;
    } read_t;

    // Address of beat index of a burst
    function automatic logic [`CPO_ADDR_W-1:0] beat_address(
        input logic [`CPO_ADDR_W-1:0] addr, input logic [`CPO_SIZE_W-1:0] size,
        input logic [`CPO_BURST_W-1:0] burst, input int len, input int index);
        logic [`CPO_ADDR_W-1:0] total;
        logic [`CPO_ADDR_W-1:0] unit;
        begin
            unit = 40'd1 << size;
            total = 40'(len + 1) << size;
            if (burst == `CPO_BURST_FIXED || index == 0) return addr;
            if (burst == `CPO_BURST_WRAP)
                return (addr & ~(total - 1)) | ((addr + (40'(index) << size)) & (total - 1));
            return (addr & ~(unit - 1)) + (40'(index) << size);
        end
    endfunction

    // Whether a burst crosses its 64-byte line
    function automatic logic crosses_line(
        input logic [`CPO_ADDR_W-1:0] addr, input logic [`CPO_SIZE_W-1:0] size,
        input logic [`CPO_BURST_W-1:0] burst, input int len);
        int total;
        int start;
        begin
            total = (len + 1) << size;
            start = int'(addr[5:0]) & ~((1 << size) - 1);
            if (burst == `CPO_BURST_FIXED) return 1'b0;
            if (burst == `CPO_BURST_WRAP) return total > 64;
            return start + total > 64;
        end
    endfunction

    // Watched byte, taken from the first write the gate holds
    logic watch_valid;
    logic [`CPO_ADDR_W-1:0] watch;

    // Write history at the watched byte, by write number
    int seq_count;
    logic [7:0] value_of[int];
    logic gated_of[int];
    logic dead_of[int];
    logic answered_of[int];
    int commit_mark;
    int epoch_mark;

    // Lines the gate must hold, from the merge rule
    logic young_valid;
    logic young_device;
    logic [`CPO_ADDR_W-1:6] young_tag;
    logic [`CPO_PROT_W-1:0] young_prot;
    logic [`CPO_CACHE_W-1:0] young_cache;
    int open_lines;
    int committed_lines;
    int aw_out;
    int b_out;
    int pass_pending;
    logic discard_q;
    logic lock_q;

    burst_t bursts[$];
    burst_t presented;
    int ahead_beats;
    int ahead_first;
    fab_write_t fab[$];
    logic [`CPO_DATA_W+`CPO_STRB_W-1:0] fab_ahead[$];
    read_t reads[$];
    logic [7:0] last_out;
    logic last_out_valid;

    wire aw_go = s_axi_awvalid && s_axi_awready;
    wire w_go = s_axi_wvalid && s_axi_wready;
    wire b_go = s_axi_bvalid && s_axi_bready;
    wire ar_go = s_axi_arvalid && s_axi_arready;
    wire r_go = s_axi_rvalid && s_axi_rready;
    wire f_aw_go = m_axi_awvalid && m_axi_awready;
    wire f_w_go = m_axi_wvalid && m_axi_wready;
    wire f_b_go = m_axi_bvalid && m_axi_bready;
    wire discard_rise = gate_discard && !discard_q;

    // Youngest live write to the watched byte in a range of write numbers
    function automatic int youngest(input int upto, input logic need_answer, input logic need_commit);
        int found;
        begin
            found = 0;
            foreach (value_of[seq]) begin
                if (seq <= upto && !dead_of[seq] && (!need_answer || answered_of[seq]) &&
                    (!need_commit || (gated_of[seq] && seq <= commit_mark)))
                    found = seq;
            end
            return found;
        end
    endfunction

    // Follow both sides of the gate
    always_ff @(posedge clk) begin
        burst_t target;
        int index;
        logic [`CPO_ADDR_W-1:0] beat_addr;
        logic refused;
        logic device;
        logic merges;
        logic [`CPO_ADDR_W-1:0] watch_now;

        if (!rst_n) begin
            watch_valid <= 1'b0;
            seq_count <= 0;
            value_of.delete();
            gated_of.delete();
            dead_of.delete();
            answered_of.delete();
            commit_mark <= 0;
            epoch_mark <= 0;
            young_valid <= 1'b0;
            open_lines <= 0;
            committed_lines <= 0;
            aw_out <= 0;
            b_out <= 0;
            pass_pending <= 0;
            discard_q <= 1'b0;
            lock_q <= 1'b0;
            bursts.delete();
            ahead_beats <= 0;
            ahead_first <= 0;
            fab.delete();
            fab_ahead.delete();
            reads.delete();
            last_out_valid <= 1'b0;
        end else begin
            discard_q <= gate_discard;
            lock_q <= lock_active;
            presented = '{s_axi_awid, s_axi_awaddr, int'(s_axi_awlen), s_axi_awsize, s_axi_awburst,
                          s_axi_awcache, s_axi_awprot, s_axi_awlock, ahead_beats, ahead_first};

            // Number each W beat and note the watched byte
            if (w_go) begin
                index = -1;
                foreach (bursts[i]) if (index < 0 && bursts[i].beats <= bursts[i].len) index = i;
                target = (index >= 0) ? bursts[index] : presented;
                beat_addr = beat_address(target.addr, target.size, target.burst, target.len,
                    target.beats);
                device = !target.cache[`CPO_CACHE_MODIFIABLE];
                refused = crosses_line(target.addr, target.size, target.burst, target.len) ||
                    target.lock || (device && target.len != 0);
                seq_count <= seq_count + 1;
                watch_now = watch;
                if (!watch_valid && lock_active && !gate_discard && !refused && (s_axi_wstrb != '0)) begin
                    for (int lane = `CPO_STRB_W - 1; lane >= 0; lane--) begin
                        if (s_axi_wstrb[lane]) watch_now = {beat_addr[`CPO_ADDR_W-1:4], 4'(lane)};
                    end
                    watch <= watch_now;
                    watch_valid <= 1'b1;
                end
                if ((watch_valid || (lock_active && !gate_discard && !refused && (s_axi_wstrb != '0))) &&
                    (beat_addr[`CPO_ADDR_W-1:4] == watch_now[`CPO_ADDR_W-1:4]) &&
                    s_axi_wstrb[watch_now[3:0]] && !(lock_active && refused)) begin
                    value_of[seq_count+1] = s_axi_wdata[watch_now[3:0]*8+:8];
                    gated_of[seq_count+1] = lock_active && !gate_discard;
                    dead_of[seq_count+1] = gate_discard;
                    answered_of[seq_count+1] = 1'b0;
                end
                if (lock_active && !gate_discard && !refused) begin
                    merges = young_valid && !young_device && !device &&
                        (young_tag == target.addr[`CPO_ADDR_W-1:6]) && (young_prot == target.prot) &&
                        (young_cache == target.cache);
                    if (!merges) begin
                        young_valid <= 1'b1;
                        young_device <= device;
                        young_tag <= target.addr[`CPO_ADDR_W-1:6];
                        young_prot <= target.prot;
                        young_cache <= target.cache;
                        open_lines <= open_lines + 1;
                    end
                end
                if (index >= 0) begin
                    if (bursts[index].beats == 0) bursts[index].first = seq_count + 1;
                    bursts[index].beats++;
                end else begin
                    if (ahead_beats == 0) ahead_first <= seq_count + 1;
                    ahead_beats <= ahead_beats + 1;
                end
            end

            // Append each AW with the beats already taken ahead of it
            if (aw_go) begin
                presented.beats = ahead_beats + ((w_go && index < 0) ? 1 : 0);
                presented.first = (ahead_beats != 0) ? ahead_first : seq_count + 1;
                bursts.push_back(presented);
                ahead_beats <= 0;
                if (!lock_active && !gate_discard) pass_pending <= pass_pending + 1;
            end

            // Retire the oldest finished burst of the answered ID
            if (b_go) begin
                index = -1;
                foreach (bursts[i]) begin
                    if (index < 0 && bursts[i].id == s_axi_bid && bursts[i].beats > bursts[i].len)
                        index = i;
                end
                if (index >= 0) begin
                    for (int seq = bursts[index].first; seq <= bursts[index].first + bursts[index].len; seq++)
                        if (value_of.exists(seq)) answered_of[seq] = 1'b1;
                    bursts.delete(index);
                end
            end

            // Commit or discard the open epoch
            if (epoch_commit && !gate_discard) begin
                commit_mark <= seq_count;
                epoch_mark <= seq_count;
                committed_lines <= committed_lines + open_lines;
                open_lines <= 0;
                young_valid <= 1'b0;
            end
            if (lock_active && !lock_q) epoch_mark <= seq_count;
            if (discard_rise) begin
                foreach (value_of[seq]) if (seq > epoch_mark) dead_of[seq] = 1'b1;
                open_lines <= 0;
                young_valid <= 1'b0;
            end
            if (!gate_discard && discard_q) epoch_mark <= seq_count;

            // Fabric writes and the bytes they carry, a W beat that leads its AW included
            if (f_aw_go) begin
                fab.push_back('{m_axi_awaddr, int'(m_axi_awlen), m_axi_awsize, m_axi_awburst, 0,
                                pass_pending == 0, 1'b0, 8'd0});
                if (pass_pending == 0) aw_out <= aw_out + 1;
                else pass_pending <= pass_pending - 1 + ((aw_go && !lock_active && !gate_discard) ? 1 : 0);
            end
            if (f_w_go) fab_ahead.push_back({m_axi_wdata, m_axi_wstrb});
            index = -1;
            foreach (fab[i]) if (index < 0 && fab[i].beats <= fab[i].len) index = i;
            while (index >= 0 && fab_ahead.size() != 0) begin
                beat_addr = beat_address(fab[index].addr, fab[index].size, fab[index].burst,
                    fab[index].len, fab[index].beats);
                if (watch_valid && (beat_addr[`CPO_ADDR_W-1:4] == watch[`CPO_ADDR_W-1:4]) &&
                    fab_ahead[0][watch[3:0]]) begin
                    fab[index].has_value = 1'b1;
                    fab[index].value = fab_ahead[0][`CPO_STRB_W+watch[3:0]*8+:8];
                    if (fab[index].gated) begin
                        last_out <= fab[index].value;
                        last_out_valid <= 1'b1;
                    end
                end
                fab[index].beats++;
                void'(fab_ahead.pop_front());
                if (fab[index].beats > fab[index].len) begin
                    index = -1;
                    foreach (fab[i]) if (index < 0 && fab[i].beats <= fab[i].len) index = i;
                end
            end
            if (f_b_go && fab.size() != 0) begin
                if (fab[0].gated) b_out <= b_out + 1;
                fab.delete(0);
            end

            // Reads and the floor of their watched byte
            if (ar_go) begin
                reads.push_back('{s_axi_arid, s_axi_araddr, int'(s_axi_arlen), s_axi_arsize,
                                  s_axi_arburst, 0, youngest(seq_count, 1'b1, 1'b0),
                                  watch_valid && !gate_discard});
            end
            if (discard_rise) foreach (reads[i]) reads[i].check = 1'b0;
            if (r_go) begin
                index = -1;
                foreach (reads[i]) if (index < 0 && reads[i].id == s_axi_rid) index = i;
                if (index >= 0) begin
                    reads[index].beat++;
                    if (s_axi_rlast) reads.delete(index);
                end
            end
        end
    end

    // Judge each read beat of the watched byte and the drained byte when the gate is empty
    // Both are registered, so the assertions below look one cycle back.
    logic read_checked;
    logic read_ok;
    logic empty_checked;
    logic empty_ok;

    always_ff @(posedge clk) begin
        int index;
        int young;
        logic [`CPO_ADDR_W-1:0] beat_addr;
        logic [7:0] seen;
        read_checked <= 1'b0;
        read_ok <= 1'b1;
        empty_checked <= 1'b0;
        empty_ok <= 1'b1;
        if (rst_n && r_go) begin
            index = -1;
            foreach (reads[i]) if (index < 0 && reads[i].id == s_axi_rid) index = i;
            if (index >= 0 && reads[index].check && reads[index].floor != 0 &&
                s_axi_rresp == `CPO_RESP_OKAY) begin
                beat_addr = beat_address(reads[index].addr, reads[index].size, reads[index].burst,
                    reads[index].len, reads[index].beat);
                if ((beat_addr[`CPO_ADDR_W-1:4] == watch[`CPO_ADDR_W-1:4]) &&
                    (watch[3:0] >= beat_addr[3:0]) &&
                    ((watch[3:0] >> reads[index].size) == (beat_addr[3:0] >> reads[index].size))) begin
                    seen = s_axi_rdata[watch[3:0]*8+:8];
                    read_checked <= 1'b1;
                    read_ok <= 1'b0;
                    foreach (value_of[seq]) begin
                        if (seq >= reads[index].floor && !dead_of[seq] && value_of[seq] == seen)
                            read_ok <= 1'b1;
                    end
                end
            end
        end
        if (rst_n && gate_empty && watch_valid) begin
            young = youngest(commit_mark, 1'b0, 1'b1);
            if (young != 0) begin
                empty_checked <= 1'b1;
                empty_ok <= last_out_valid && (last_out == value_of[young]);
            end
        end
    end

    // Nothing uncommitted reaches the fabric
    a_line_after_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        f_aw_go && (pass_pending == 0) |-> aw_out < committed_lines);

    a_no_write_until_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_go && !lock_active && !gate_discard |-> (aw_out == committed_lines) && (b_out == aw_out));

    // Committed writes leave once, the youngest last
    a_lines_leave_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        gate_empty |-> (aw_out == committed_lines) && (b_out == aw_out));

    a_youngest_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) empty_checked |-> empty_ok);

    // Reads see the youngest bytes
    a_read_youngest :
    assert property (@(posedge clk) disable iff (!rst_n) read_checked |-> read_ok);

    c_line_leaves :
    cover property (@(posedge clk) disable iff (!rst_n) f_aw_go && (pass_pending == 0));
    c_read_checked :
    cover property (@(posedge clk) disable iff (!rst_n) read_checked);

endmodule

bind cpo_gate cpo_gate_props_sva #(
    .LINES(LINES)
) u_gate_props_sva (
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
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .lock_active(lock_active),
    .gate_discard(gate_discard),
    .epoch_commit(epoch_commit),
    .gate_empty(gate_empty)
);
