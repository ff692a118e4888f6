// Rapakivi-C2C shared definitions: widths, fields, opcodes and states
`ifndef RK_DEFS_VH
`define RK_DEFS_VH

// Addresses and lines
`define RK_ADDR_W 52
`define RK_LINE_BYTES 128
`define RK_LINE_OFFSET_W 7
`define RK_LINE_ADDR_W 45
`define RK_SECTORS 8
`define RK_SECTOR_BYTES 16
`define RK_SECTOR_W 128
`define RK_SECTOR_IDX_W 3
`define RK_MASK_W 8
`define RK_LINE_W 1024
`define RK_REGION_OFFSET_W 10
`define RK_REGION_ADDR_W 42
`define RK_REGION_LINES 8
`define RK_PAGE_OFFSET_W 12
`define RK_PAGE_64K_OFFSET_W 16

// GPU AXI4 ports
`define RK_AXI_ADDR_W 52
`define RK_AXI_DATA_W 512
`define RK_AXI_STRB_W 64
`define RK_AXI_ID_W 10
`define RK_AXI_LEN_W 8
`define RK_AXI_SIZE_W 3
`define RK_AXI_BURST_W 2
`define RK_AXI_RESP_W 2
`define RK_AXI_CACHE_W 4
`define RK_AXI_PROT_W 3
`define RK_AXI_BURST_FIXED 2'd0
`define RK_AXI_BURST_INCR 2'd1
`define RK_AXI_BURST_WRAP 2'd2
`define RK_AXI_RESP_OKAY 2'd0
`define RK_AXI_RESP_SLVERR 2'd2
`define RK_AXI_RESP_DECERR 2'd3
`define RK_AXI_MAX_SIZE 3'd6

// GPU memory AXI4 master: IDs below 0x80 are host-request trackers, 0x80 and up the maintenance engine
`define RK_MEM_ID_W 8
`define RK_MEM_ID_MAINT 8'h80

// GPU L1 lookup and invalidation ports
`define RK_LOOKUP_ID_W 8
`define RK_LOOKUP_LATENCY 8
`define RK_INVAL_SIZE_W 2
`define RK_INVAL_LINE 2'd0
`define RK_INVAL_REGION 2'd1
`define RK_INVAL_PAGE_4K 2'd2
`define RK_INVAL_PAGE_64K 2'd3

// APB
`define RK_APB_ADDR_W 12
`define RK_APB_DATA_W 32

// Flit: payload [511:0], link word [575:512], CRC [607:576]
`define RK_SLOTS 4
`define RK_SLOT_W 128
`define RK_SLOT_IDX_W 2
`define RK_SLOT_COUNT_W 3
`define RK_PAYLOAD_W 512
`define RK_LINK_WORD_W 64
`define RK_CRC_W 32
`define RK_FLIT_W 608
`define RK_FLIT_PAYLOAD 511:0
`define RK_FLIT_LINK_WORD 575:512
`define RK_FLIT_CRC 607:576
`define RK_CRC_POLY 32'h04C1_1DB7
`define RK_CRC_INIT 32'hFFFF_FFFF

// Link word, sequenced part (stored in the replay buffer)
`define RK_LW_SEQ 7:0
`define RK_LW_KINDS 19:8
`define RK_LW_CRD_REQ 23:20
`define RK_LW_CRD_WRT 27:24
`define RK_LW_CRD_SNP 31:28
`define RK_LW_CRD_RSP 35:32
`define RK_LW_CRD_DAT 39:36
`define RK_LW_CRD 39:20
`define RK_LW_INIT 40
`define RK_LW_JUST_RESET 41
`define RK_LW_SEQUENCED_W 42
// Link word, per-transmission part
`define RK_LW_SEQUENCED 42
`define RK_LW_ACK_VALID 43
`define RK_LW_ACK_SEQ 51:44
`define RK_LW_REPLAY_REQ 52
`define RK_LW_REPLAY_SEQ 60:53
`define RK_SEQ_W 8
`define RK_CRD_RETURN_W 4
`define RK_CRD_RETURN_MAX 15
`define RK_KIND_W 3
`define RK_KINDS_W 12
`define RK_REPLAY_ENTRY_W 554

// INIT flit, payload slot 0: initial credits per channel
`define RK_INIT_CRD_W 16
`define RK_INIT_CRD_REQ 15:0
`define RK_INIT_CRD_WRT 31:16
`define RK_INIT_CRD_SNP 47:32
`define RK_INIT_CRD_RSP 63:48
`define RK_INIT_CRD_DAT 79:64

// Slot kinds
`define RK_KIND_EMPTY 3'd0
`define RK_KIND_REQ 3'd1
`define RK_KIND_WRT 3'd2
`define RK_KIND_SNP 3'd3
`define RK_KIND_RSP 3'd4
`define RK_KIND_DAT 3'd5
`define RK_KIND_DATA 3'd6

// Link channels (credit classes)
`define RK_CHANNELS 5
`define RK_CH_W 3
`define RK_CH_REQ 3'd0
`define RK_CH_WRT 3'd1
`define RK_CH_SNP 3'd2
`define RK_CH_RSP 3'd3
`define RK_CH_DAT 3'd4

// Receive buffer depths (headers for REQ, SNP, RSP; slots for WRT, DAT)
`define RK_RX_DEPTH_REQ 256
`define RK_RX_DEPTH_WRT 256
`define RK_RX_DEPTH_SNP 64
`define RK_RX_DEPTH_RSP 256
// DAT covers its credit loop at the largest PHY delay with half to spare
`define RK_RX_DEPTH_DAT 512
`define RK_REPLAY_DEPTH 192
`define RK_REPLAY_TIMEOUT 256
`define RK_PHY_MAX_DELAY 24
// After its reset an agent ignores received flits for this many cycles, so
// every flit its peer sent before seeing its first INIT has arrived
`define RK_LINK_QUIET 64

// Link bring-up states
`define RK_LINK_STATE_W 2
`define RK_LINK_TRAIN 2'd0
`define RK_LINK_INIT_SEEN 2'd1
`define RK_LINK_UP 2'd2

// Packet header (one 128-bit slot)
`define RK_HDR_OPCODE 4:0
`define RK_HDR_ERR 7:5
`define RK_HDR_MASK 15:8
`define RK_HDR_TAG 27:16
`define RK_HDR_LINE 76:32
`define RK_HDR_PARTIAL 77
`define RK_HDR_ZERO_LOW 31:28
`define RK_HDR_ZERO_HIGH 127:78
`define RK_OPCODE_W 5
`define RK_ERR_W 3
`define RK_TAG_W 12

// Bits of an RSP header the receive buffer keeps (OPCODE, ERR, MASK, TAG)
`define RK_RSP_FIELD_W 28

// Opcodes, device to host
`define RK_OP_READ_SECTORS 5'h01
`define RK_OP_WRITE_SECTORS 5'h02
`define RK_OP_RECALL 5'h03
`define RK_OP_MEM_READ_DATA 5'h04
`define RK_OP_MEM_CLAIM_DONE 5'h05
`define RK_OP_MEM_WRITE_DONE 5'h06
`define RK_OP_MEM_ERROR 5'h07
// Opcodes, host to device
`define RK_OP_READ_DATA 5'h10
`define RK_OP_READ_ERROR 5'h11
`define RK_OP_WRITE_DONE 5'h12
`define RK_OP_RECALL_ACK 5'h13
`define RK_OP_DEVICE_FLUSH_DONE 5'h14
`define RK_OP_MEM_READ 5'h15
`define RK_OP_MEM_CLAIM 5'h16
`define RK_OP_MEM_WRITE 5'h17

// Error codes
`define RK_ERR_OK 3'd0
`define RK_ERR_SLVERR 3'd1
`define RK_ERR_DECERR 3'd2
`define RK_ERR_POISON 3'd3
`define RK_ERR_LINK 3'd4
`define RK_ERR_PROTOCOL 3'd5

// Device agent sizes
`define RK_MSHRS 256
`define RK_MSHR_W 8
`define RK_WAITERS 1024
`define RK_WAITER_W 10
`define RK_OUTSTANDING_W 4
`define RK_AXI_IDS 1024
`define RK_GRANULE_W 2
`define RK_GRANULE_16 2'd0
`define RK_GRANULE_32 2'd1
`define RK_GRANULE_64 2'd2
`define RK_GRANULE_128 2'd3
`define RK_FILTER_WAYS 8
`define RK_RECALL_TRACKERS 32
`define RK_RECALL_TAG_W 5
`define RK_HOST_TRACKERS 128
`define RK_HOST_WRITE_TRACKERS 16

// Host agent sizes
`define RK_CLIENT_WAYS 8
`define RK_CLIENT_WAY_W 3
`define RK_CLIENT_MSHRS 128
`define RK_CLIENT_MSHR_W 7
`define RK_WRITEBACK_ENTRIES 32
`define RK_WRITEBACK_W 5
`define RK_LINK_EPOCH_W 4
`define RK_PROXY_TAGS 128
`define RK_PROXY_TAG_W 7
`define RK_PROXY_WRITE_TAGS 16
`define RK_PROXY_KIND_W 2
`define RK_PROXY_READ 2'd0
`define RK_PROXY_CLAIM 2'd1
`define RK_PROXY_WRITE 2'd2
`define RK_HOST_RECALLS 32
`define RK_HOST_RECALL_W 5

// Host fabric
`define RK_FAB_TXN_W 8
`define RK_FAB_OP_W 4
`define RK_FAB_DATA_W 512
`define RK_FAB_HALF_SECTORS 4
// Tracker numbers on the fabric: client MSHRs from 0, writeback entries, recall trackers
`define RK_FAB_TXN_WB_BASE 8'h80
`define RK_FAB_TXN_RECALL_BASE 8'hA0

// Fabric requests, agent to home (class normal unless noted)
`define RK_FAB_RD_SHARED 4'h1
`define RK_FAB_RD_UNIQUE 4'h2
`define RK_FAB_WRITE_BACK 4'h3
`define RK_FAB_EVICT 4'h4
`define RK_FAB_RECALL_LINE 4'h5
// Fabric requests, home to agent (device range)
`define RK_FAB_MEM_RD 4'h8
`define RK_FAB_MEM_CLAIM 4'h9
`define RK_FAB_MEM_WR 4'hA
`define RK_FAB_DEV_FLUSH 4'hB
// Fabric snoops, home to agent
`define RK_FAB_SNP_SHARED 4'h1
`define RK_FAB_SNP_INVALID 4'h2
// Fabric responses, agent to home
`define RK_FAB_SNP_RESP 4'h1
`define RK_FAB_COMP_ACK 4'h2
`define RK_FAB_MEM_CLAIM_DONE 4'h3
`define RK_FAB_MEM_WR_ACCEPT 4'h4
`define RK_FAB_MEM_WR_RETIRED 4'h5
`define RK_FAB_MEM_ERROR 4'h6
`define RK_FAB_DEV_FLUSH_REQ 4'h7
// Fabric responses, home to agent
`define RK_FAB_COMP 4'h1
`define RK_FAB_WB_ACK 4'h2
`define RK_FAB_RECALL_DONE 4'h3
`define RK_FAB_DEV_FLUSH_DONE 4'h4
// Fabric data kinds
`define RK_FAB_DAT_FILL 4'h1
`define RK_FAB_DAT_WRITE_BACK 4'h2
`define RK_FAB_DAT_SNP 4'h3
`define RK_FAB_DAT_MEM_READ 4'h4
`define RK_FAB_DAT_MEM_WRITE 4'h5

// MOESI line states
`define RK_MOESI_W 3
`define RK_MOESI_I 3'd0
`define RK_MOESI_S 3'd1
`define RK_MOESI_E 3'd2
`define RK_MOESI_O 3'd3
`define RK_MOESI_M 3'd4

// Filter entry states
`define RK_FILTER_STATE_W 2
`define RK_FILTER_INVALID 2'd0
`define RK_FILTER_VALID 2'd1
`define RK_FILTER_RECALLING 2'd2

// Filter sizes and host operations
`define RK_FILTER_ENTRIES 8192
`define RK_HOST_TRACKER_W 7
`define RK_HOP_RESULT_W 2
`define RK_HOP_GRANTED 2'd0
`define RK_HOP_PARKED 2'd1
`define RK_HOP_UNCOVERED 2'd2
`define RK_ANSWER_COUNT_W 10

// Maintenance ring commands (32 bytes, little-endian)
`define RK_CMD_W 256
`define RK_CMD_BYTES 32
`define RK_CMD_OPCODE 7:0
`define RK_CMD_IRQ 8
`define RK_CMD_SIZE 17:16
`define RK_CMD_ZERO_WORD0 63:18
`define RK_CMD_ADDR 115:64
`define RK_CMD_ZERO_ADDR 127:116
`define RK_CMD_LIMIT 180:128
`define RK_CMD_ZERO_LIMIT 255:181
`define RK_CMD_OP_W 8
`define RK_CMD_PAGE_FLUSH 8'h01
`define RK_CMD_FILTER_DRAIN 8'h02
`define RK_CMD_FENCE 8'h03
`define RK_CMD_SIZE_4K 2'd0
`define RK_CMD_SIZE_64K 2'd1
`define RK_RING_INDEX_W 16
`define RK_RING_LOG_SIZE_W 5
`define RK_RING_ERR_MALFORMED 4'd1
`define RK_RING_ERR_FETCH 4'd2
`define RK_RING_ERR_W 4

// Registers (byte offsets on APB)
`define RK_REG_ID 12'h000
`define RK_REG_VERSION 12'h004
`define RK_REG_CONTROL 12'h008
`define RK_REG_STATUS 12'h00C
`define RK_REG_IRQ_STATUS 12'h010
`define RK_REG_IRQ_ENABLE 12'h014
`define RK_REG_ERROR_LOG 12'h018
`define RK_REG_CNT_CONTROL 12'h01C
// Link counters, both builds
`define RK_REG_CNT_FLITS_TX 12'h040
`define RK_REG_CNT_SLOTS_TX 12'h044
`define RK_REG_CNT_DATA_TX 12'h048
`define RK_REG_CNT_FLITS_RX 12'h04C
`define RK_REG_CNT_CRC_ERR 12'h050
`define RK_REG_CNT_REPLAY 12'h054
`define RK_REG_CNT_IDLE_TX 12'h058
`define RK_REG_CNT_CYCLES 12'h05C
`define RK_REG_CNT_SLOTS_RX 12'h060
`define RK_REG_CNT_DATA_RX 12'h064
// Device agent counters
`define RK_REG_CNT_READS 12'h080
`define RK_REG_CNT_READS_MERGED 12'h084
`define RK_REG_CNT_FOLLOWUPS 12'h088
`define RK_REG_CNT_READ_REQS 12'h08C
`define RK_REG_CNT_SECTORS_REQ 12'h090
`define RK_REG_CNT_SECTORS_RX 12'h094
`define RK_REG_CNT_SECTORS_DISCARDED 12'h098
`define RK_REG_CNT_WRITES 12'h09C
`define RK_REG_FILTER_VALID 12'h0A0
`define RK_REG_FILTER_HIGH 12'h0A4
`define RK_REG_CNT_RECALLS 12'h0A8
`define RK_REG_CNT_RECALLS_DONE 12'h0AC
`define RK_REG_RECALLS_IN_FLIGHT 12'h0B0
`define RK_REG_CNT_VICTIM_WAITS 12'h0B4
`define RK_REG_CNT_HOST_REQS 12'h0B8
`define RK_REG_CNT_HOST_PARKED 12'h0BC
// Host agent counters
`define RK_REG_CNT_CLIENT_HITS 12'h080
`define RK_REG_CNT_CLIENT_MISSES 12'h084
`define RK_REG_CNT_SNOOPS 12'h088
`define RK_REG_CNT_WRITEBACKS 12'h08C
`define RK_REG_CNT_PROXY_READS 12'h090
`define RK_REG_CNT_PROXY_CLAIMS 12'h094
`define RK_REG_CNT_PROXY_WRITES 12'h098
`define RK_REG_CNT_RECALLS_RX 12'h09C
`define RK_REG_CNT_RECALL_LINES 12'h0A0
`define RK_REG_HOST_RECALLS_IN_FLIGHT 12'h0A4
`define RK_REG_CNT_POISON 12'h0A8
// Command ring, device agent
`define RK_REG_RING_BASE_LO 12'h0C0
`define RK_REG_RING_BASE_HI 12'h0C4
`define RK_REG_RING_SIZE 12'h0C8
`define RK_REG_RING_TAIL 12'h0CC
`define RK_REG_RING_HEAD 12'h0D0
`define RK_REG_RING_DONE 12'h0D4
`define RK_REG_RING_CONTROL 12'h0D8
`define RK_REG_RING_ERROR 12'h0DC
// Error logs: CODE, ADDR_LO, ADDR_HI, COUNT for each class
`define RK_REG_LOG_BASE 12'h100
`define RK_REG_LOG_STRIDE 12'h010
`define RK_LOG_PROTOCOL 3'd0
`define RK_LOG_LINK 3'd1
`define RK_LOG_MEMORY 3'd2
`define RK_LOG_RING 3'd3
`define RK_LOG_POISON 3'd4
`define RK_LOG_CLASSES 5
`define RK_LOG_CLASS_W 3
// Errors of one class in one cycle, at most 5 on either build
`define RK_LOG_COUNT_W 3
// Counter snapshot: every counter also reads at its offset plus this
`define RK_REG_SNAPSHOT_OFFSET 12'h200
// Register fields
`define RK_STATUS_LINK_UP 0
`define RK_STATUS_FILTER_TRUSTED 1
`define RK_STATUS_RING_BUSY 2
`define RK_IRQ_W 7
`define RK_IRQ_LINK_DOWN 0
`define RK_IRQ_LINK_ERROR 1
`define RK_IRQ_PROTOCOL_ERROR 2
`define RK_IRQ_RING_COMPLETE 3
`define RK_IRQ_RING_ERROR 4
`define RK_IRQ_MEMORY_ERROR 5
`define RK_IRQ_POISON 6
`define RK_CNT_SNAPSHOT 0
`define RK_CNT_CLEAR 1
`define RK_LOG_CODE_W 8
`define RK_LOG_VALID 31
`define RK_RING_BASE_ALIGN_W 6
`define RK_RING_LOG_SIZE_MIN 5'd1
`define RK_RING_LOG_SIZE_MAX 5'd16
`define RK_RING_ENABLE 0
`define RK_RING_RESTART 1
`define RK_RING_STOPPED 2
`define RK_RING_ERROR_VALID 31
`define RK_RING_ERROR_CAUSE 19:16
`define RK_RING_ERROR_INDEX 15:0
`define RK_ID_DEVICE 32'h524B_4441
`define RK_ID_HOST 32'h524B_4841
`define RK_VERSION 32'h0001_0000

`endif
