// Logic BIST testbench definitions

`ifndef TB_BIST_DEFS_SVH
`define TB_BIST_DEFS_SVH

`include "cpo_bist_defs.vh"

// Core model size
`define TB_DEPTH 4096
`define TB_DEPTH_W 12
`define TB_LEN_W 13

// Injected core faults
`define TB_FAULT_NONE 3'd0
`define TB_FAULT_STUCK_AT 3'd1
`define TB_FAULT_SLOW_RISE 3'd2
`define TB_FAULT_BROKEN 3'd3
`define TB_FAULT_STUCK_CHAIN 3'd4
`define TB_FAULT_STUCK_ALL 3'd5

// Offline answers
`define TB_ANSWER_ACK 2'd0
`define TB_ANSWER_DENY 2'd1
`define TB_ANSWER_NONE 2'd2
`define TB_ANSWER_BOTH 2'd3

// Memory latency modes
`define TB_LAT_FIXED 2'd0
`define TB_LAT_RANDOM 2'd1

`endif
