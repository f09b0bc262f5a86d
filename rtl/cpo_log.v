// Device-read log

`include "cpo_defs.vh"

module cpo_log #(
    parameter ENTRIES = `CPO_LOG_ENTRIES
) (
    input wire clk,
    input wire rst_n,
    input wire [`CPO_RET_SLOTS-1:0] pri_ret_valid,
    input wire [`CPO_FID_W-1:0] s_axi_awid,
    input wire [`CPO_ADDR_W-1:0] s_axi_awaddr,
    input wire [`CPO_LEN_W-1:0] s_axi_awlen,
    input wire [`CPO_SIZE_W-1:0] s_axi_awsize,
    input wire [`CPO_BURST_W-1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [`CPO_CACHE_W-1:0] s_axi_awcache,
    input wire [`CPO_PROT_W-1:0] s_axi_awprot,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [`CPO_DATA_W-1:0] s_axi_wdata,
    input wire [`CPO_STRB_W-1:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [`CPO_FID_W-1:0] s_axi_bid,
    output wire [`CPO_RESP_W-1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [`CPO_FID_W-1:0] s_axi_arid,
    input wire [`CPO_ADDR_W-1:0] s_axi_araddr,
    input wire [`CPO_LEN_W-1:0] s_axi_arlen,
    input wire [`CPO_SIZE_W-1:0] s_axi_arsize,
    input wire [`CPO_BURST_W-1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [`CPO_CACHE_W-1:0] s_axi_arcache,
    input wire [`CPO_PROT_W-1:0] s_axi_arprot,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [`CPO_FID_W-1:0] s_axi_rid,
    output wire [`CPO_DATA_W-1:0] s_axi_rdata,
    output wire [`CPO_RESP_W-1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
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
    input wire lock_active,
    input wire gate_discard,
    input wire epoch_commit,
    output wire log_room,
    output wire log_ckpt_req,
    output wire log_replaying,
    output wire log_fault,
    output wire [`CPO_CAUSE_W-1:0] log_fault_cause
);

    localparam FID_W = `CPO_FID_W;
    localparam ADDR_W = `CPO_ADDR_W;
    localparam SIZE_W = `CPO_SIZE_W;
    localparam DATA_W = `CPO_DATA_W;
    localparam RESP_W = `CPO_RESP_W;

    // Read address fields, ID at the top
    localparam AR_W = FID_W + ADDR_W + `CPO_LEN_W + SIZE_W + `CPO_BURST_W + 1 + `CPO_CACHE_W +
        `CPO_PROT_W;

    // Read data fields, ID at the top
    localparam R_W = FID_W + DATA_W + RESP_W + 1;
    localparam R_LAST = 0;
    localparam R_RESP_LSB = 1;
    localparam R_DATA_LSB = R_RESP_LSB + RESP_W;
    localparam R_ID_LSB = R_DATA_LSB + DATA_W;

    // Entry fields: the read's address, size, ID and attributes, then its data beat
    localparam E_RESP_LSB = 0;
    localparam E_DATA_LSB = E_RESP_LSB + RESP_W;
    localparam E_CACHE_LSB = E_DATA_LSB + DATA_W;
    localparam E_PROT_LSB = E_CACHE_LSB + `CPO_CACHE_W;
    localparam E_ID_LSB = E_PROT_LSB + `CPO_PROT_W;
    localparam E_SIZE_LSB = E_ID_LSB + FID_W;
    localparam E_ADDR_LSB = E_SIZE_LSB + SIZE_W;
    localparam ENTRY_W = E_ADDR_LSB + ADDR_W;
    localparam MATCH_W = ADDR_W + SIZE_W + FID_W;

    // Entry pointers carry one wrap bit
    localparam INDEX_W = $clog2(ENTRIES);
    localparam PTR_W = INDEX_W + 1;
    localparam [PTR_W-1:0] PTR_FULL = ENTRIES;

    // Reads outstanding at the fabric per core ID, tracked in lock only
    localparam IDS = 1 << `CPO_ID_W;
    localparam COUNT_W = 7;

    // Answer jobs
    localparam JOB_W = 2;
    localparam [JOB_W-1:0] JOB_IDLE = 2'd0;
    localparam [JOB_W-1:0] JOB_LOOK = 2'd1;
    localparam [JOB_W-1:0] JOB_SEND = 2'd2;
    localparam KIND_W = 2;
    localparam [KIND_W-1:0] KIND_DELIVER = 2'd0;
    localparam [KIND_W-1:0] KIND_REPLAY = 2'd1;
    localparam [KIND_W-1:0] KIND_ERROR = 2'd2;
    localparam [KIND_W-1:0] KIND_DISCARD = 2'd3;

    // Log pointers
    reg [PTR_W-1:0] base_reg;
    reg [PTR_W-1:0] base_next;
    reg [PTR_W-1:0] tail_reg;
    reg [PTR_W-1:0] tail_next;
    reg [PTR_W-1:0] deliver_reg;
    reg [PTR_W-1:0] deliver_next;
    reg [PTR_W-1:0] replay_reg;
    reg [PTR_W-1:0] replay_next;

    // Device read at the fabric
    reg pend_valid_reg;
    reg pend_valid_next;
    reg [MATCH_W+`CPO_PROT_W+`CPO_CACHE_W-1:0] pend_ar_reg;

    // Newest device load not yet retired by the primary
    reg load_waiting_reg;

    // Answer job
    reg [JOB_W-1:0] job_state_reg;
    reg [JOB_W-1:0] job_state_next;
    reg [KIND_W-1:0] job_kind_reg;
    reg [KIND_W-1:0] job_kind_next;
    reg [FID_W-1:0] job_id_reg;
    reg [FID_W-1:0] job_id_next;
    reg [ADDR_W-1:0] job_addr_reg;
    reg [ADDR_W-1:0] job_addr_next;
    reg [SIZE_W-1:0] job_size_reg;
    reg [SIZE_W-1:0] job_size_next;
    reg job_clear_reg;

    // Faults and status
    reg diverged_reg;
    reg diverged_next;
    reg fault_reg;
    reg fault_next;
    reg [`CPO_CAUSE_W-1:0] fault_cause_reg;
    reg [`CPO_CAUSE_W-1:0] fault_cause_next;
    reg discard_seen_reg;
    reg ckpt_req_reg;
    reg burst_open_reg;
    reg offer_fabric_reg;
    reg offer_log_reg;
    reg [COUNT_W-1:0] id_count_reg[0:IDS-1];
    reg [IDS-1:0] id_zero_reg;

    wire [PTR_W-1:0] used;
    wire full;
    wire replaying;
    wire discard_rise;
    wire [INDEX_W-1:0] tail_index;
    wire [INDEX_W-1:0] deliver_index;
    wire [INDEX_W-1:0] replay_index;
    wire deliver_ready;
    wire device_issue;
    wire keep_newest;

    wire [AR_W-1:0] ar_in_data;
    wire head_valid;
    wire [AR_W-1:0] head_data;
    wire head_take;
    wire [FID_W-1:0] head_id;
    wire [ADDR_W-1:0] head_addr;
    wire [SIZE_W-1:0] head_size;
    wire [`CPO_CACHE_W-1:0] head_cache;
    wire [`CPO_PROT_W-1:0] head_prot;
    wire head_device;
    wire head_intercept;
    wire [`CPO_ID_W-1:0] head_slot;
    wire head_id_clear;
    wire head_pass_ok;
    wire ar_pass;
    wire job_take_ar;
    reg offer_ar_reg;
    reg open_reg;

    wire [R_W-1:0] r_in_data;
    wire fab_valid;
    wire [R_W-1:0] fab_data;
    wire fab_ready;
    wire [FID_W-1:0] fab_id;
    wire record_beat;
    wire record;
    wire sel_log;
    wire fab_offer;
    wire log_offer;
    wire log_zero;
    wire log_sent;
    wire fab_sent;
    wire count_done;

    reg ram_read;
    reg [INDEX_W-1:0] ram_read_index;
    wire [ENTRY_W-1:0] entry_in;
    // The replay compares address, size and ID, so the stored attributes are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ENTRY_W-1:0] entry_out;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [MATCH_W-1:0] entry_match;
    wire [MATCH_W-1:0] job_match;
    wire job_id_clear;

    // Open the ports one cycle after reset
    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else begin
            open_reg <= 1'b1;
        end
    end

    // Pass writes straight through
    assign m_axi_awid = s_axi_awid;
    assign m_axi_awaddr = s_axi_awaddr;
    assign m_axi_awlen = s_axi_awlen;
    assign m_axi_awsize = s_axi_awsize;
    assign m_axi_awburst = s_axi_awburst;
    assign m_axi_awlock = s_axi_awlock;
    assign m_axi_awcache = s_axi_awcache;
    assign m_axi_awprot = s_axi_awprot;
    assign m_axi_awvalid = s_axi_awvalid && open_reg;
    assign s_axi_awready = m_axi_awready && open_reg;
    assign m_axi_wdata = s_axi_wdata;
    assign m_axi_wstrb = s_axi_wstrb;
    assign m_axi_wlast = s_axi_wlast;
    assign m_axi_wvalid = s_axi_wvalid && open_reg;
    assign s_axi_wready = m_axi_wready && open_reg;
    assign s_axi_bid = m_axi_bid;
    assign s_axi_bresp = m_axi_bresp;
    assign s_axi_bvalid = m_axi_bvalid && open_reg;
    assign m_axi_bready = s_axi_bready && open_reg;

    // Log occupancy and modes
    assign used = tail_reg - base_reg;
    assign full = (used == PTR_FULL);
    assign replaying = (replay_reg != tail_reg);
    assign discard_rise = gate_discard && !discard_seen_reg;
    assign tail_index = tail_reg[INDEX_W-1:0];
    assign deliver_index = deliver_reg[INDEX_W-1:0];
    assign replay_index = replay_reg[INDEX_W-1:0];
    assign deliver_ready = (deliver_reg != tail_reg);

    // Register the read address first
    assign ar_in_data = {
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_arlock,
        s_axi_arcache,
        s_axi_arprot
    };

    cpo_axi_slice #(
        .WIDTH(AR_W)
    ) u_ar_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(s_axi_arvalid),
        .s_ready(s_axi_arready),
        .s_data(ar_in_data),
        .m_valid(head_valid),
        .m_ready(head_take),
        .m_data(head_data)
    );

    assign {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
    } = head_data;

    assign head_id = m_axi_arid;
    assign head_addr = m_axi_araddr;
    assign head_size = m_axi_arsize;
    assign head_cache = m_axi_arcache;
    assign head_prot = m_axi_arprot;

    // Sort device reads from the rest
    // A read already offered to the fabric stays offered, even if a replay has just begun.
    // One not yet offered when a rollback starts is answered with zero data, as the gate does.
    assign head_device = !head_cache[`CPO_CACHE_MODIFIABLE];
    assign head_intercept = lock_active && head_device &&
        (replaying || diverged_reg || gate_discard) && !offer_ar_reg;
    assign head_slot = head_id[`CPO_ID_W-1:0];
    assign head_id_clear = id_zero_reg[head_slot];

    // Issue a device read in lock only behind every older read of its ID
    // The first response with that ID is then the device's own, so it can be recorded.
    assign head_pass_ok = !head_device || !lock_active || offer_ar_reg ||
        (!pend_valid_reg && head_id_clear);
    assign m_axi_arvalid = head_valid && !head_intercept && head_pass_ok;
    assign ar_pass = m_axi_arvalid && m_axi_arready;
    assign job_take_ar = head_valid && head_intercept && (job_state_reg == JOB_IDLE) &&
        !deliver_ready;
    assign head_take = ar_pass || job_take_ar;

    always @(posedge clk) begin
        if (!rst_n) begin
            offer_ar_reg <= 1'b0;
        end else begin
            offer_ar_reg <= m_axi_arvalid && !m_axi_arready;
        end
    end

    // Register the fabric's read data
    assign r_in_data = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};

    cpo_axi_slice #(
        .WIDTH(R_W)
    ) u_r_slice (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(m_axi_rvalid),
        .s_ready(m_axi_rready),
        .s_data(r_in_data),
        .m_valid(fab_valid),
        .m_ready(fab_ready),
        .m_data(fab_data)
    );

    assign fab_id = fab_data[R_ID_LSB+:FID_W];

    // Record the pending device read's response
    assign record_beat = fab_valid && pend_valid_reg && (fab_id == pend_ar_reg[FID_W+`CPO_PROT_W+
        `CPO_CACHE_W-1:`CPO_PROT_W+`CPO_CACHE_W]);
    assign record = record_beat && !full;

    // Offer one source at a time and keep it until taken
    // A log answer goes between fabric bursts only, and waits behind older reads of its ID.
    assign job_id_clear = (job_kind_reg == KIND_DELIVER) || job_clear_reg;
    assign log_offer = (job_state_reg == JOB_SEND) && job_id_clear;
    assign fab_offer = fab_valid && !record_beat;
    assign sel_log = offer_log_reg || (!offer_fabric_reg && log_offer && !burst_open_reg);

    assign s_axi_rvalid = sel_log || fab_offer;
    assign s_axi_rid = sel_log ? job_id_reg : fab_id;
    assign log_zero = (job_kind_reg == KIND_ERROR) || (job_kind_reg == KIND_DISCARD);
    assign s_axi_rdata = sel_log ? (log_zero ? {DATA_W{1'b0}} : entry_out[E_DATA_LSB+:DATA_W]) :
        fab_data[R_DATA_LSB+:DATA_W];
    assign s_axi_rresp = sel_log ? ((job_kind_reg == KIND_ERROR) ? `CPO_RESP_SLVERR :
        log_zero ? `CPO_RESP_OKAY : entry_out[E_RESP_LSB+:RESP_W]) :
        fab_data[R_RESP_LSB+:RESP_W];
    assign s_axi_rlast = sel_log ? 1'b1 : fab_data[R_LAST];

    assign log_sent = sel_log && s_axi_rready;
    assign fab_sent = !sel_log && fab_offer && s_axi_rready;
    assign fab_ready = record_beat ? !full : (!sel_log && s_axi_rready);

    always @(posedge clk) begin
        if (!rst_n) begin
            offer_fabric_reg <= 1'b0;
            offer_log_reg <= 1'b0;
            burst_open_reg <= 1'b0;
        end else begin
            offer_fabric_reg <= !sel_log && fab_offer && !s_axi_rready;
            offer_log_reg <= sel_log && !s_axi_rready;
            if (fab_sent) begin
                burst_open_reg <= !fab_data[R_LAST];
            end
        end
    end

    // Count reads at the fabric per ID while in lock
    assign count_done = (fab_sent && fab_data[R_LAST]) || record;

    genvar id;
    generate
        for (id = 0; id < IDS; id = id + 1) begin : g_id_count
            localparam [`CPO_ID_W-1:0] SLOT = id;
            wire count_up = ar_pass && (head_slot == SLOT);
            wire count_down = count_done && (fab_id[`CPO_ID_W-1:0] == SLOT);

            reg [COUNT_W-1:0] count_next;

            always @* begin
                count_next = id_count_reg[id];
                if (count_up && !count_down) begin
                    count_next = id_count_reg[id] + 1'b1;
                end else if (count_down && !count_up) begin
                    count_next = id_count_reg[id] - 1'b1;
                end
            end

            // Keep a zero flag beside each count to shorten the lookup
            always @(posedge clk) begin
                if (!rst_n || !lock_active) begin
                    id_count_reg[id] <= {COUNT_W{1'b0}};
                    id_zero_reg[id]  <= 1'b1;
                end else begin
                    id_count_reg[id] <= count_next;
                    id_zero_reg[id]  <= (count_next == {COUNT_W{1'b0}});
                end
            end
        end
    endgenerate

    // Remember the device read at the fabric
    always @* begin
        pend_valid_next = pend_valid_reg;
        if (record) begin
            pend_valid_next = 1'b0;
        end
        if (ar_pass && head_device && lock_active) begin
            pend_valid_next = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pend_valid_reg <= 1'b0;
        end else begin
            pend_valid_reg <= pend_valid_next;
        end
    end

    always @(posedge clk) begin
        if (ar_pass && head_device && lock_active) begin
            pend_ar_reg <= {head_addr, head_size, head_id, head_prot, head_cache};
        end
    end

    // Watch the newest device load until the primary retires something
    // A device load is issued only from the head of the reorder buffer, so the first retirement
    // after its read is issued or replayed is the load itself.
    assign device_issue = (ar_pass && head_device && lock_active) || (job_take_ar && !gate_discard);

    always @(posedge clk) begin
        if (!rst_n || !lock_active) begin
            load_waiting_reg <= 1'b0;
        end else if (device_issue) begin
            load_waiting_reg <= 1'b1;
        end else if (pri_ret_valid != {`CPO_RET_SLOTS{1'b0}}) begin
            load_waiting_reg <= 1'b0;
        end
    end

    // Write each recorded entry at the tail
    assign entry_in = {pend_ar_reg, fab_data[R_DATA_LSB+:DATA_W], fab_data[R_RESP_LSB+:RESP_W]};

    cpo_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_entries (
        .clk(clk),
        .wr_en(record),
        .wr_addr(tail_index),
        .wr_data(entry_in),
        .wr_mask({ENTRY_W{1'b1}}),
        .rd_en(ram_read),
        .rd_addr(ram_read_index),
        .rd_data(entry_out)
    );

    assign entry_match = entry_out[E_ID_LSB+:MATCH_W];
    assign job_match   = {job_addr_reg, job_size_reg, job_id_reg};

    // Answer from the log, one read at a time
    // Device reads are single beats issued one at a time, so one job engine is enough.
    always @* begin
        job_state_next = job_state_reg;
        job_kind_next = job_kind_reg;
        job_id_next = job_id_reg;
        job_addr_next = job_addr_reg;
        job_size_next = job_size_reg;
        ram_read = 1'b0;
        ram_read_index = deliver_index;
        diverged_next = diverged_reg;
        fault_next = 1'b0;
        fault_cause_next = fault_cause_reg;

        case (job_state_reg)
            JOB_IDLE: begin
                if (deliver_ready) begin
                    // Hand over a recorded response the first time
                    ram_read = 1'b1;
                    ram_read_index = deliver_index;
                    job_state_next = JOB_LOOK;
                    job_kind_next = KIND_DELIVER;
                end else if (job_take_ar) begin
                    job_id_next   = head_id;
                    job_addr_next = head_addr;
                    job_size_next = head_size;
                    if (gate_discard) begin
                        job_state_next = JOB_SEND;
                        job_kind_next  = KIND_DISCARD;
                    end else if (diverged_reg) begin
                        job_state_next = JOB_SEND;
                        job_kind_next  = KIND_ERROR;
                    end else begin
                        ram_read = 1'b1;
                        ram_read_index = replay_index;
                        job_state_next = JOB_LOOK;
                        job_kind_next = KIND_REPLAY;
                    end
                end
            end

            JOB_LOOK: begin
                job_state_next = JOB_SEND;
                if (job_kind_reg == KIND_DELIVER) begin
                    job_id_next = entry_out[E_ID_LSB+:FID_W];
                end else if (entry_match != job_match) begin
                    // Answer a diverging read with an error and stop the replay
                    job_kind_next = KIND_ERROR;
                    diverged_next = 1'b1;
                    fault_next = 1'b1;
                    fault_cause_next = `CPO_CAUSE_REPLAY_DIVERGE;
                end
            end

            JOB_SEND: begin
                if (log_sent) begin
                    job_state_next = JOB_IDLE;
                end
            end

            default: begin
                job_state_next = JOB_IDLE;
            end
        endcase

        // Report replay entries left over at a commit
        if (epoch_commit && lock_active && replaying && !fault_next) begin
            fault_next = 1'b1;
            fault_cause_next = `CPO_CAUSE_REPLAY_UNUSED;
        end

        if (!lock_active) begin
            diverged_next = 1'b0;
        end
    end

    // Move the pointers
    // A commit frees every entry except the newest one when its load has not retired, because
    // the drained cores hold that load at the head until drain_req falls and it retires in the
    // new epoch. A device read still at the fabric is recorded into the new epoch on its return.
    assign keep_newest = !pend_valid_reg && (tail_reg != base_reg) &&
        (load_waiting_reg || deliver_ready);

    always @* begin
        base_next = base_reg;
        tail_next = tail_reg;
        deliver_next = deliver_reg;
        replay_next = replay_reg;

        if (record) begin
            tail_next = tail_reg + 1'b1;
            if (!replaying && !gate_discard) begin
                replay_next = replay_reg + 1'b1;
            end
        end
        if (log_sent && (job_kind_reg == KIND_DELIVER)) begin
            deliver_next = deliver_reg + 1'b1;
        end
        if ((job_state_reg == JOB_LOOK) && (job_kind_reg == KIND_REPLAY)) begin
            if (entry_match == job_match) begin
                replay_next = replay_reg + 1'b1;
            end else begin
                replay_next = tail_next;
            end
        end

        if (epoch_commit && lock_active) begin
            base_next   = keep_newest ? (tail_reg - 1'b1) : tail_reg;
            replay_next = tail_next;
        end

        // Replay the open epoch after a rollback
        if (discard_rise && lock_active) begin
            replay_next = base_next;
        end

        // Empty the log outside lock once every response is handed over
        if (!lock_active) begin
            replay_next = tail_next;
            if (deliver_next == tail_next) begin
                base_next = tail_next;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            base_reg <= {PTR_W{1'b0}};
            tail_reg <= {PTR_W{1'b0}};
            deliver_reg <= {PTR_W{1'b0}};
            replay_reg <= {PTR_W{1'b0}};
            job_state_reg <= JOB_IDLE;
            job_kind_reg <= KIND_DELIVER;
            diverged_reg <= 1'b0;
            fault_reg <= 1'b0;
            fault_cause_reg <= `CPO_CAUSE_NONE;
            discard_seen_reg <= 1'b0;
            ckpt_req_reg <= 1'b0;
        end else begin
            base_reg <= base_next;
            tail_reg <= tail_next;
            deliver_reg <= deliver_next;
            replay_reg <= replay_next;
            job_state_reg <= job_state_next;
            job_kind_reg <= job_kind_next;
            diverged_reg <= diverged_next;
            fault_reg <= fault_next;
            fault_cause_reg <= fault_cause_next;
            discard_seen_reg <= gate_discard;
            ckpt_req_reg <= lock_active && !gate_discard && full;
        end
    end

    // Look the job's ID up a cycle ahead to keep the counters off the answer path
    // A stale zero is safe because no read may take the ID of a device read in flight.
    always @(posedge clk) begin
        job_clear_reg <= id_zero_reg[job_id_next[`CPO_ID_W-1:0]];
    end

    always @(posedge clk) begin
        job_id_reg   <= job_id_next;
        job_addr_reg <= job_addr_next;
        job_size_reg <= job_size_next;
    end

    // A replay compares reads instead of recording them, so it needs no room
    assign log_room = replaying || ((used + {{(PTR_W - 1) {1'b0}}, pend_valid_reg}) < PTR_FULL);
    assign log_ckpt_req = ckpt_req_reg;
    assign log_replaying = lock_active && replaying;
    assign log_fault = fault_reg;
    assign log_fault_cause = fault_cause_reg;

endmodule
