// Gate reserve checks

`include "cpo_defs.vh"

module cpo_gate_reserve_sva #(
    parameter int LINES = `CPO_LINES
) (
    input logic clk,
    input logic rst_n,
    input logic lock_active,
    input logic gate_discard,
    input logic epoch_commit,
    input logic ckpt_req,
    input logic gate_ckpt_req,
    input logic store_taken,
    input logic [$clog2(LINES):0] commit_ptr,
    input logic [$clog2(LINES):0] tail_ptr
);

    localparam int PTR_W = $clog2(LINES) + 1;

    // Reserve figures of the specification
    localparam int STORE_BUFFER = 64;
    localparam int STORES_PER_CYCLE = 2;
    localparam int TRIGGER_CYCLES = 6;
    localparam int INTAKE_BEATS = 4;
    localparam int RESERVE = STORE_BUFFER + STORES_PER_CYCLE * TRIGGER_CYCLES + INTAKE_BEATS;
    localparam int REQUEST_FALL = 4;

    default clocking cb @(posedge clk);
    endclocking

    // Take the reset as sampled at the edge, because it is synchronous
    // verilog_format: off
    default disable iff (!$sampled(rst_n));
    // verilog_format: on

    // Count the stores taken after a request
    // A burst counts once, merged or not, because each store may need a line of its own. The
    // count starts in the first cycle the checkpoint unit or the gate asks for a checkpoint and
    // ends with the commit or discard that closes the epoch.
    logic [PTR_W-1:0] open_count;
    logic [2:0] settle;
    logic requested;
    logic counting;
    logic [PTR_W-1:0] open_at_request;
    logic [15:0] late_stores;

    assign open_count = tail_ptr - commit_ptr;
    assign requested = lock_active && !gate_discard && settle == '0 && (ckpt_req || gate_ckpt_req);

    // Ignore requests for 4 cycles after a commit or discard
    // The gate's request may take that long to fall, so a count started then would belong to no
    // checkpoint. A new request in those cycles starts its count up to 4 stores late.
    always @(posedge clk) begin
        if (!rst_n || epoch_commit || gate_discard || !lock_active) begin
            settle <= 3'(REQUEST_FALL);
        end else if (settle != '0) begin
            settle <= settle - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || epoch_commit || gate_discard || !lock_active) begin
            counting <= 1'b0;
            open_at_request <= '0;
            late_stores <= '0;
        end else if (!counting) begin
            if (requested) begin
                counting <= 1'b1;
                open_at_request <= open_count;
                late_stores <= 16'(store_taken);
            end
        end else if (store_taken && late_stores != '1) begin
            late_stores <= late_stores + 1'b1;
        end
    end

    // Check the reserve covers the late stores
    a_late_stores_in_reserve :
    assert property (counting |-> late_stores <= 16'(RESERVE));

    a_open_and_late_fit :
    assert property (counting |-> 32'(open_at_request) + 32'(late_stores) <= LINES);

    c_late_store :
    cover property (counting && store_taken);

endmodule

bind cpo_pair cpo_gate_reserve_sva #(
    .LINES(LINES)
) u_gate_reserve_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lock_active(lock_active),
    .gate_discard(gate_discard),
    .epoch_commit(epoch_commit),
    .ckpt_req(ckpt_req),
    .gate_ckpt_req(gate_ckpt_req),
    .store_taken(mux_axi_awvalid && mux_axi_awready),
    .commit_ptr(u_gate.commit_reg),
    .tail_ptr(u_gate.tail_reg)
);
