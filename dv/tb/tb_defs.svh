// Testbench definitions

`ifndef TB_DEFS_SVH
`define TB_DEFS_SVH

`include "cpo_defs.vh"

// Fabric address map, one copy per fabric port
`define TB_MEM_BASE 40'h00_8000_0000
`define TB_MEM_BYTES 65536
`define TB_MEM_BEATS 4096
`define TB_REGION_BYTES 16384
`define TB_DEV_BASE 40'h00_1000_0000
`define TB_DEV_BYTES 4096
`define TB_DEV_REGION_BYTES 256

// Code windows: region k runs at TB_CODE_BASE + k * 64 KB, in a 4 KB loop
`define TB_CODE_BASE 64'h0000_0000_2000_0000
`define TB_CODE_STRIDE 64'h0000_0000_0001_0000
`define TB_CODE_BYTES 4096

// Core state image words
`define TB_W_PC 0
`define TB_W_REG0 1
`define TB_REGS 7
`define TB_W_ACC 8
`define TB_W_SEED 9
`define TB_W_TAKEN 10
`define TB_W_INSTRET 11
`define TB_W_CSR0 12

// AXI IDs the core models use
`define TB_DEV_RID 6'd62
`define TB_DEV_WID 6'd63

// Instruction kinds
`define TB_K_ALU 4'd0
`define TB_K_CSR 4'd1
`define TB_K_BR 4'd2
`define TB_K_LD 4'd3
`define TB_K_LDL 4'd4
`define TB_K_ST 4'd5
`define TB_K_STL 4'd6
`define TB_K_DLD 4'd7
`define TB_K_DST 4'd8
`define TB_K_TRAP 4'd9

// Injection kinds
`define TB_INJ_NONE 5'd0
`define TB_INJ_STATE 5'd1
`define TB_INJ_RETIRE 5'd2
`define TB_INJ_AW 5'd3
`define TB_INJ_W 5'd4
`define TB_INJ_AR 5'd5
`define TB_INJ_BREADY 5'd6
`define TB_INJ_RREADY 5'd7
`define TB_INJ_AWVALID 5'd8
`define TB_INJ_WVALID 5'd9
`define TB_INJ_ARVALID 5'd10
`define TB_INJ_DRAIN_ACK 5'd11
`define TB_INJ_ST_RDATA 5'd12
`define TB_INJ_FLUSH_ACK 5'd20
`define TB_INJ_RET_FIELD 5'd21
`define TB_INJ_REG 5'd22
`define TB_INJ_PC 5'd23
`define TB_INJ_EXTRA_AR 5'd24

// Accesses an AW, W or AR injection may hit
`define TB_SEL_ANY 2'd0
`define TB_SEL_DEVICE 2'd1
`define TB_SEL_NORMAL 2'd2
`define TB_SEL_MID_BURST 2'd3

// ID of the extra read an injection adds
`define TB_EXTRA_RID 6'd61

// APB response checks
`define TB_APB_ANY 2'd0
`define TB_APB_OKAY 2'd1
`define TB_APB_REFUSED 2'd2


// Composite helpers run by the helper service
`define TB_SVC_WAIT_MODE 5'd1
`define TB_SVC_ENTER_LOCK 5'd2
`define TB_SVC_EXIT_LOCK 5'd3
`define TB_SVC_SETUP_BOOT 5'd4
`define TB_SVC_REG_REFUSED 5'd5
`define TB_SVC_HALT_ALL 5'd6
`define TB_SVC_WAIT_QUIET 5'd7
`define TB_SVC_WAIT_FABRIC_IDLE 5'd8
`define TB_SVC_EXPECT_COUNTERS 5'd9
`define TB_SVC_EXPECT_NO_FAULT 5'd10
`define TB_SVC_WAIT_CHANGE 5'd11
`define TB_SVC_WAIT_INJECTION 5'd12
`define TB_SVC_WAIT_FAULT 5'd13
`define TB_SVC_CLEAR_FAULT 5'd14

`endif
