`ifndef CTC_DEFS_VH
`define CTC_DEFS_VH

// shipped configuration
`define CTC_NUM_L1 8
`define CTC_NUM_SLICE 4
`define CTC_NUM_CTX 8
`define CTC_NUM_SLOT 1024
`define CTC_LANES 4

// common widths
`define CTC_L1_ID_W 3
`define CTC_SLICE_ID_W 2
`define CTC_CTX_W 3
`define CTC_SLOT_W 10
`define CTC_VER_W 8
`define CTC_ADDR_W 40
`define CTC_COORD_W 16
`define CTC_TILE_ADDR_W 32
`define CTC_SECTOR_W 512
`define CTC_LINE_W 1024
`define CTC_TEXEL_W 32
`define CTC_WEIGHT_W 4
`define CTC_QUOTA_W 7
`define CTC_WAY_MASK_W 16
`define CTC_PART_MODE_W 2
`define CTC_TB_RATE_W 9
`define CTC_TB_DEPTH_W 16
`define CTC_BEAT_CAP_W 10

// l1 geometry
`define CTC_L1_BANKS 4
`define CTC_L1_SETS 16
`define CTC_L1_WAYS 4
`define CTC_L1_LINES 256
`define CTC_L1_LINE_IDX_W 8
`define CTC_L1_ROW_W 6
`define CTC_MISS_ID_W 5
`define CTC_L1_MISSES 32
`define CTC_ROB_DEPTH 64
`define CTC_DESC_CACHE_ENTRIES 16

// l2 geometry
`define CTC_L2_SETS 128
`define CTC_L2_WAYS 16
`define CTC_MSHR_ENTRIES 64
`define CTC_MSHR_IDX_W 6
`define CTC_TARGET_POOL 256

// axi
`define CTC_AXI_ID_W 6
`define CTC_AXI_DATA_W 256
`define CTC_AXI_LEN_W 8
`define CTC_AXIL_ADDR_W 16
`define CTC_AXIL_DATA_W 32
`define CTC_AXI_RESP_OKAY 2'b00
`define CTC_AXI_RESP_EXOKAY 2'b01
`define CTC_AXI_RESP_SLVERR 2'b10
`define CTC_AXI_RESP_DECERR 2'b11
`define CTC_AXI_BURST_INCR 2'b01
`define CTC_AXI_SIZE_32B 3'b101

// texel size codes (log2 of bytes)
`define CTC_TEXEL_1B 2'd0
`define CTC_TEXEL_2B 2'd1
`define CTC_TEXEL_4B 2'd2
`define CTC_TEXEL_8B 2'd3

// partition modes
`define CTC_PART_SHARED 2'd0
`define CTC_PART_PARTITIONED 2'd1
`define CTC_PART_STEREO 2'd2

// metadata codes
`define CTC_META_CONSTANT 4'd0
`define CTC_META_RAW 4'd8

// decompressor input kinds
`define CTC_DECOMP_KIND_W 2
`define CTC_DECOMP_RAW 2'd0
`define CTC_DECOMP_CODED 2'd1
`define CTC_DECOMP_CONSTANT 2'd2
`define CTC_DECOMP_FAILED 2'd3
`define CTC_DECOMP_HEADER_W 48
`define CTC_DECOMP_WINDOW_W 768

// scrubber sweep
`define CTC_SWEEP_INDEX_W 11
`define CTC_SWEEP_STEPS 2048

// descriptor record
`define CTC_DESC_W 128
`define CTC_DESC_ENABLE 0
`define CTC_DESC_BASE 28:1
`define CTC_DESC_PITCH 44:29
`define CTC_DESC_TEXEL 46:45
`define CTC_DESC_COMP 47
`define CTC_DESC_META 75:48
`define CTC_DESC_CTX 78:76
`define CTC_DESC_CLEAR 110:79
`define CTC_DESC_VERSION 118:111
`define CTC_DESC_BASE_W 28
`define CTC_DESC_PITCH_W 16

// descriptor register words within a slot
`define CTC_DW_BASE_LO 3'd0
`define CTC_DW_BASE_HI 3'd1
`define CTC_DW_PITCH 3'd2
`define CTC_DW_FORMAT 3'd3
`define CTC_DW_META_LO 3'd4
`define CTC_DW_META_HI 3'd5
`define CTC_DW_CLEAR 3'd6
`define CTC_DW_VERSION 3'd7

// miss request, l1 to slice
`define CTC_REQ_W 138
`define CTC_REQ_L1 2:0
`define CTC_REQ_MISS_ID 7:3
`define CTC_REQ_SLOT 17:8
`define CTC_REQ_VERSION 25:18
`define CTC_REQ_CTX 28:26
`define CTC_REQ_COMP 29
`define CTC_REQ_CLEAR 61:30
`define CTC_REQ_TILE 93:62
`define CTC_REQ_LINE 94
`define CTC_REQ_SECTOR 95
`define CTC_REQ_META_ADDR 135:96
`define CTC_REQ_META_NIBBLE 136
`define CTC_REQ_OUTDATED 137

// sector fill, slice to l1
`define CTC_FILL_W 521
`define CTC_FILL_L1 2:0
`define CTC_FILL_MISS_ID 7:3
`define CTC_FILL_ERROR 8
`define CTC_FILL_DATA 520:9

// error status bits
`define CTC_ERR_SLOT_DISABLED 0
`define CTC_ERR_BAD_FORMAT 1
`define CTC_ERR_DECODE 2
`define CTC_ERR_READ 3
`define CTC_ERR_META_READ 4
`define CTC_ERR_CONFIG 5
`define CTC_ERR_XLATE 6
`define CTC_ERR_W 7

// address translation
`define CTC_XLATE_BASE_W 28
`define CTC_XLATE_PAGE_W 24
`define CTC_XLATE_KIND_W 2
`define CTC_XLATE_KIND_L1 2'd0
`define CTC_XLATE_KIND_L2 2'd1
`define CTC_XLATE_KIND_READ 2'd2

`endif
