// Chirripo-DCLS shared definitions

`ifndef CPO_DEFS_VH
`define CPO_DEFS_VH

// Cluster shape
`define CPO_PAIRS 2
`define CPO_CORES 4

// Core AXI4 ports
`define CPO_ADDR_W 40
`define CPO_DATA_W 128
`define CPO_STRB_W 16
`define CPO_ID_W 6
`define CPO_LEN_W 8
`define CPO_SIZE_W 3
`define CPO_BURST_W 2
`define CPO_CACHE_W 4
`define CPO_PROT_W 3
`define CPO_RESP_W 2

// Fabric ID: the MSB names the core of the pair
`define CPO_FID_W 7

// AXI encodings
`define CPO_BURST_FIXED 2'b00
`define CPO_BURST_INCR 2'b01
`define CPO_BURST_WRAP 2'b10
`define CPO_RESP_OKAY 2'b00
`define CPO_RESP_EXOKAY 2'b01
`define CPO_RESP_SLVERR 2'b10
`define CPO_RESP_DECERR 2'b11
`define CPO_SIZE_16B 3'd4
// AxCACHE[1] (modifiable) clear marks a device access
`define CPO_CACHE_MODIFIABLE 1

// Compared AXI payloads: {id, addr, len, size, burst, lock, cache, prot} and {data, strb, last}
`define CPO_AXI_A_W 67
`define CPO_AXI_WD_W 145

// Retire port
`define CPO_RET_SLOTS 6
`define CPO_RET_PC_W 64
`define CPO_RET_INSN_W 32
`define CPO_RET_RD_W 5
`define CPO_RET_DATA_W 64
`define CPO_SIG_W 64

// State port
`define CPO_ST_ADDR_W 10
`define CPO_ST_DATA_W 64
`define CPO_ST_CTRL_WORD 10'd512
`define CPO_ST_PC_WORD 10'd0
`define CPO_CTRL_WRITE_THROUGH 0
`define CPO_ST_MAX_LATENCY 4

// Interrupt levels per core
`define CPO_IRQ_W 4

// Gated write buffer
`define CPO_LINES 256
`define CPO_LINE_IDX_W 8
`define CPO_LINE_BYTES 64
`define CPO_LINE_BITS 512
`define CPO_TAG_W 34
`define CPO_BEATS_PER_LINE 4
`define CPO_GATE_RESERVE 80
`define CPO_GATE_OPEN_LIMIT 176
`define CPO_FWD_JOBS 4
`define CPO_NORMAL_FID 7'd0

// Device-read log
`define CPO_LOG_ENTRIES 8

// Run-time ranges
`define CPO_SKEW_W 5
`define CPO_SKEW_MIN 1
`define CPO_SKEW_MAX 16
`define CPO_INTERVAL_W 17
`define CPO_INTERVAL_MIN 256
`define CPO_INTERVAL_MAX 65536
`define CPO_WMARK_W 7
`define CPO_WMARK_MIN 25
`define CPO_WMARK_MAX 100
`define CPO_RETRY_W 3
`define CPO_IMG_W 10
`define CPO_IMG_MIN 64
`define CPO_IMG_MAX 512
`define CPO_TMO_LOG_W 5
`define CPO_TMO_LOG_MIN 8
`define CPO_TMO_LOG_MAX 20
`define CPO_IDLE_LOG_MIN 8
`define CPO_IDLE_LOG_MAX 20
`define CPO_BOOT_W 64

// Timeout classes
`define CPO_TMO_DRAIN 2'd0
`define CPO_TMO_FLUSH 2'd1
`define CPO_TMO_STATE 2'd2
`define CPO_TMO_GATE 2'd3

// Pair modes
`define CPO_MODE_W 2
`define CPO_MODE_SPLIT 2'd0
`define CPO_MODE_LOCK 2'd1
`define CPO_MODE_FAULT 2'd2

// Sequencer phases
`define CPO_PH_W 5
`define CPO_PH_SPLIT 5'd0
`define CPO_PH_EN_DRAIN 5'd1
`define CPO_PH_EN_FLUSH 5'd2
`define CPO_PH_EN_COPY 5'd3
`define CPO_PH_EN_VERIFY 5'd4
`define CPO_PH_EN_RELEASE 5'd5
`define CPO_PH_LOCK 5'd6
`define CPO_PH_CK_DRAIN 5'd7
`define CPO_PH_CK_COMPARE 5'd8
`define CPO_PH_CK_RELEASE 5'd9
`define CPO_PH_RB_FLUSH 5'd10
`define CPO_PH_RB_RESTORE 5'd11
`define CPO_PH_RB_RELEASE 5'd12
`define CPO_PH_EX_FLUSH 5'd13
`define CPO_PH_EX_WRITE 5'd14
`define CPO_PH_EX_RELEASE 5'd15
`define CPO_PH_FAULT 5'd16
`define CPO_PH_FC_DRAIN 5'd17
`define CPO_PH_FC_FLUSH 5'd18
`define CPO_PH_FC_WRITE 5'd19
`define CPO_PH_FC_RELEASE 5'd20

// Fault causes
`define CPO_CAUSE_W 4
`define CPO_CAUSE_NONE 4'd0
`define CPO_CAUSE_TMO_DRAIN 4'd1
`define CPO_CAUSE_TMO_FLUSH 4'd2
`define CPO_CAUSE_TMO_STATE 4'd3
`define CPO_CAUSE_TMO_GATE 4'd4
`define CPO_CAUSE_ENTRY_VERIFY 4'd5
`define CPO_CAUSE_RETRY_LIMIT 4'd6
`define CPO_CAUSE_SELFTEST 4'd7
`define CPO_CAUSE_REPLAY_DIVERGE 4'd8
`define CPO_CAUSE_REPLAY_UNUSED 4'd9
`define CPO_CAUSE_WRITE_ERROR 4'd10
`define CPO_CAUSE_MISMATCH 4'd11

// Comparator lanes
`define CPO_LANES 12
`define CPO_LANE_W 4
`define CPO_LANE_AW 4'd0
`define CPO_LANE_W_DATA 4'd1
`define CPO_LANE_AR 4'd2
`define CPO_LANE_AWVALID 4'd3
`define CPO_LANE_WVALID 4'd4
`define CPO_LANE_ARVALID 4'd5
`define CPO_LANE_BREADY 4'd6
`define CPO_LANE_RREADY 4'd7
`define CPO_LANE_DRAIN_ACK 4'd8
`define CPO_LANE_FLUSH_ACK 4'd9
`define CPO_LANE_RETIRE 4'd10
`define CPO_LANE_SELFTEST 4'd11

// APB register map
`define CPO_APB_ADDR_W 12
`define CPO_APB_DATA_W 32
`define CPO_REG_ID 12'h000
`define CPO_REG_VERSION 12'h004
`define CPO_REG_CYCLE 12'h008
`define CPO_REG_FAULT_SUMMARY 12'h00C
`define CPO_PAIR_BASE 12'h100
`define CPO_PAIR_STRIDE 12'h100
`define CPO_REG_MODE_REQ 8'h00
`define CPO_REG_STATUS 8'h04
`define CPO_REG_SKEW 8'h08
`define CPO_REG_INTERVAL 8'h0C
`define CPO_REG_WATERMARK 8'h10
`define CPO_REG_RETRY_LIMIT 8'h14
`define CPO_REG_IMAGE_WORDS 8'h18
`define CPO_REG_TIMEOUT 8'h1C
`define CPO_REG_BOOT_LO 8'h20
`define CPO_REG_BOOT_HI 8'h24
`define CPO_REG_PBOOT_LO 8'h28
`define CPO_REG_PBOOT_HI 8'h2C
`define CPO_REG_IDLE 8'h30
`define CPO_REG_CNT_CKPT 8'h40
`define CPO_REG_CNT_ROLLBACK 8'h44
`define CPO_REG_CNT_ENTRY 8'h48
`define CPO_REG_CNT_EXIT 8'h4C
`define CPO_REG_CNT_REFUSED 8'h50
`define CPO_REG_CNT_PROTERR 8'h54
`define CPO_REG_CNT_SELFTEST 8'h58
`define CPO_REG_CNT_OFFLINE_DENY 8'h5C
`define CPO_REG_FAULT_CAUSE 8'h60
`define CPO_REG_FAULT_DETAIL 8'h64
`define CPO_REG_FAULT_COUNT 8'h68
`define CPO_REG_FAULT_CLEAR 8'h6C
`define CPO_REG_MISMATCH_TIME 8'h70
`define CPO_REG_MISMATCH_LANE 8'h74
// STATUS fields added with the offline handshake
`define CPO_STATUS_OFFLINE_EVEN_BIT 24
`define CPO_STATUS_OFFLINE_ODD_BIT 25
`define CPO_ID_VALUE 32'h4350_4F01
`define CPO_VERSION_VALUE 32'h0001_0000

// Dual-rail fault output
`define CPO_FAULT_OK 2'b01
`define CPO_FAULT_FATAL 2'b10

`endif
