// Ipatinga-NTB shared definitions

`ifndef IPN_DEFS_VH
`define IPN_DEFS_VH

// Sizes are guarded by ifndef so that the formal build can override them

// Stream widths
`define IPN_DATA_W 512
`define IPN_BV_W 64
`define IPN_DW_PER_BEAT 16
`define IPN_BAR_HIT_W 3
`define IPN_BAR_HIT_BAR0 0
`define IPN_BAR_HIT_BAR2 1
`define IPN_BAR_HIT_BAR4 2

// TLP header fields
`define IPN_ADDR_W 64
`define IPN_LEN_W 10
`define IPN_RID_W 16
// Tags: a requester's, all ten bits, and the proxy tag of the bridge's own reads
`define IPN_REQ_TAG_W 10
`ifndef IPN_TAG_W
`define IPN_TAG_W 8
`endif
`define IPN_TC_W 3
`define IPN_ATTR_W 3
`define IPN_BE_W 4
`define IPN_HDR_W 128
`define IPN_BCNT_W 12
`define IPN_LADDR_W 7
`define IPN_CPL_STATUS_W 3

// Attribute bits as placed in the record (PCIe Attr[2:0])
`define IPN_ATTR_NS 0
`define IPN_ATTR_RO 1
`define IPN_ATTR_IDO 2

// Fmt field
`define IPN_FMT_3DW_NODATA 3'b000
`define IPN_FMT_4DW_NODATA 3'b001
`define IPN_FMT_3DW_DATA 3'b010
`define IPN_FMT_4DW_DATA 3'b011
`define IPN_FMT_PREFIX 3'b100

// Type field
`define IPN_TYPE_MEM 5'b00000
`define IPN_TYPE_MEM_LOCKED 5'b00001
`define IPN_TYPE_IO 5'b00010
`define IPN_TYPE_CFG0 5'b00100
`define IPN_TYPE_CFG1 5'b00101
`define IPN_TYPE_CPL 5'b01010
`define IPN_TYPE_CPL_LOCKED 5'b01011
`define IPN_TYPE_FETCH_ADD 5'b01100
`define IPN_TYPE_SWAP 5'b01101
`define IPN_TYPE_CAS 5'b01110
`define IPN_TYPE_MSG_PREFIX 2'b10

// Message codes
`define IPN_MSG_VENDOR_TYPE0 8'h7E
`define IPN_MSG_VENDOR_TYPE1 8'h7F

// Completion status
`define IPN_CPL_SC 3'b000
`define IPN_CPL_UR 3'b001
`define IPN_CPL_CRS 3'b010
`define IPN_CPL_CA 3'b100

// Decoded request kind, carried in the request record
`define IPN_KIND_W 4
`define IPN_KIND_MWR 4'd0
`define IPN_KIND_MRD 4'd1
`define IPN_KIND_MRD_LOCKED 4'd2
`define IPN_KIND_IO_RD 4'd3
`define IPN_KIND_IO_WR 4'd4
`define IPN_KIND_CFG_RD 4'd5
`define IPN_KIND_CFG_WR 4'd6
`define IPN_KIND_ATOMIC 4'd7
`define IPN_KIND_MSG 4'd8
`define IPN_KIND_MSG_VENDOR1 4'd9
`define IPN_KIND_CPL 4'd10
`define IPN_KIND_ATOMIC_CAS 4'd11
`define IPN_KIND_RESERVED 4'd15

// Config shadow encodings
`define IPN_MPS_W 3
`define IPN_MPS_128 3'd0
`define IPN_MPS_256 3'd1
`define IPN_BUS_W 8
`define IPN_DEVICE_W 5

// Flow control
`define IPN_HDR_CRED_W 12
`define IPN_DATA_CRED_W 16
`define IPN_REL_HDR_W 8
`define IPN_REL_DATA_W 12
`define IPN_TLP_DATA_CRED_W 9
`ifndef IPN_INIT_PH
`define IPN_INIT_PH 12'd64
`endif
`ifndef IPN_INIT_PD
`define IPN_INIT_PD 16'd1024
`endif
`ifndef IPN_INIT_NPH
`define IPN_INIT_NPH 12'd32
`endif
`ifndef IPN_INIT_NPD
`define IPN_INIT_NPD 16'd32
`endif
`define IPN_INIT_CPLH 12'd0
`define IPN_INIT_CPLD 16'd0
`define IPN_CRED_PH 0
`define IPN_CRED_PD 1
`define IPN_CRED_NPH 2
`define IPN_CRED_NPD 3
`define IPN_CRED_CPLH 4
`define IPN_CRED_CPLD 5
`define IPN_CRED_CLASSES 6

// Posted queue
`ifndef IPN_PQ_ROWS
`define IPN_PQ_ROWS 256
`endif
`ifndef IPN_PQ_ROW_W
`define IPN_PQ_ROW_W 8
`endif
`ifndef IPN_PQ_ENTRIES
`define IPN_PQ_ENTRIES 64
`endif
`ifndef IPN_PQ_ENTRY_W
`define IPN_PQ_ENTRY_W 6
`endif
`define IPN_SEQ_W 8
`define IPN_MAX_ROWS_W 3
`define IPN_MAX_PAYLOAD_DW 64

// Posted record kinds
`define IPN_PREC_KIND_W 2
`define IPN_PREC_FORWARD 2'd0
`define IPN_PREC_SKIP 2'd1
`define IPN_PREC_DOORBELL 2'd2
`define IPN_PREC_REGISTER 2'd3

// Non-posted decisions
`define IPN_NP_ACTION_W 3
`define IPN_NP_UR 3'd0
`define IPN_NP_CA 3'd1
`define IPN_NP_BAR0_READ 3'd2
`define IPN_NP_FORWARD 3'd3
`define IPN_NP_DROP 3'd4
`ifndef IPN_NP_QUEUE_DEPTH
`define IPN_NP_QUEUE_DEPTH 32
`endif

// Read path
`ifndef IPN_NPQ_IDX_W
`define IPN_NPQ_IDX_W 5
`endif
`define IPN_MRRS_W 3
`ifndef IPN_PIECES
`define IPN_PIECES 128
`endif
`ifndef IPN_PIECE_W
`define IPN_PIECE_W 7
`endif
`ifndef IPN_TAGS
`define IPN_TAGS 256
`endif
// Short tag class and its cap on live pieces, for Extended Tag Field Enable clear
`ifndef IPN_TAGS_SHORT
`define IPN_TAGS_SHORT 32
`endif
`ifndef IPN_PIECES_SHORT
`define IPN_PIECES_SHORT 16
`endif
`ifndef IPN_GRANULES
`define IPN_GRANULES 128
`endif
`ifndef IPN_GRANULE_W
`define IPN_GRANULE_W 7
`endif
`define IPN_GRANULE_BYTES 256
`define IPN_GRANULE_DW_W ($clog2(`IPN_GRANULE_BYTES / 4))
`define IPN_MAX_PIECE_GRANULES_W 5
`ifndef IPN_CBUF_ROWS
`define IPN_CBUF_ROWS 512
`endif
`ifndef IPN_CBUF_ROW_W
`define IPN_CBUF_ROW_W 9
`endif
`define IPN_REQ_BYTES_W 13
`define IPN_REQ_SERIAL_W 8
`define IPN_PIECE_ROW_W (`IPN_MAX_PIECE_GRANULES_W + `IPN_GRANULE_DW_W - `IPN_DW_LANE_W)
// Counts of returned completions, compared modulo their width
`define IPN_RCPL_COUNT_W 9
`define IPN_RCPL_LEN_W 7
`define IPN_RCPL_DATA_CRED_W 5
`define IPN_DW_LANE_W 4
`define IPN_US_W 16
`define IPN_WINDOWS 2
`define IPN_WIN_DIRECT 0
`define IPN_WIN_LUT 1

// Commit scopes: what a shadow write touched
`define IPN_SCOPE_W 5
`define IPN_SCOPE_HOST_DIRECT 0
`define IPN_SCOPE_HOST_LUT 1
`define IPN_SCOPE_SECURE_DIRECT 2
`define IPN_SCOPE_SECURE_LUT 3
`define IPN_SCOPE_ALL 4
`define IPN_WIN_CTRL_W 9

// Error request types: bit positions of the AER Uncorrectable Error Status register
`define IPN_ERR_TYPE_W 5
`define IPN_ERR_NONE 5'd0
`define IPN_ERR_POISONED 5'd12
`define IPN_ERR_CPL_TIMEOUT 5'd14
`define IPN_ERR_COMPLETER_ABORT 5'd15
`define IPN_ERR_UNEXPECTED_CPL 5'd16
`define IPN_ERR_RECEIVER_OVERFLOW 5'd17
`define IPN_ERR_MALFORMED 5'd18
`define IPN_ERR_UNSUPPORTED 5'd20
`define IPN_ERR_INTERNAL 5'd22

// Audit reasons, one per arriving TLP at most
`define IPN_REASON_W 4
`define IPN_REASON_NONE 4'd0
`define IPN_REASON_MALFORMED 4'd1
`define IPN_REASON_POISONED 4'd2
`define IPN_REASON_UNSUPPORTED_TYPE 4'd3
`define IPN_REASON_ONEWAY_RECEIVER_BAR0 4'd4
`define IPN_REASON_BAR0_SIZE 4'd5
`define IPN_REASON_OUTSIDE_WINDOW 4'd6
`define IPN_REASON_ONEWAY_SENDER_NP 4'd7
`define IPN_REASON_DEST_UNAVAILABLE 4'd8
`define IPN_REASON_ONEWAY_OR_CONTAINED 4'd9
`define IPN_REASON_POLICY 4'd10
`define IPN_REASON_SECURE_RANGE 4'd11
`define IPN_REASON_OVERFLOW 4'd12
`define IPN_REASON_UNEXPECTED_CPL 4'd13
`define IPN_REASON_NO_READ_PATH 4'd14
`define IPN_REASON_DISCARD 4'd15

// Windows
`define IPN_WIN_SIZE_W 6
`define IPN_WIN_SIZE_MIN 6'd20
`define IPN_WIN_SIZE_MAX 6'd36
`ifndef IPN_SEGMENTS
`define IPN_SEGMENTS 128
`endif
`ifndef IPN_SEGMENT_W
`define IPN_SEGMENT_W 7
`endif
`define IPN_SECURE_RANGES 4
`define IPN_SEG_TARGET_W 51
`define IPN_SEG_TARGET_LSB 13
`ifndef IPN_SEG_ADDR_W
`define IPN_SEG_ADDR_W 8
`endif
`define IPN_PAGE_W 52

// Sides
`define IPN_SIDE_HOST 1'b0
`define IPN_SIDE_SECURE 1'b1
`define IPN_SIDE_ID_HOST 0
`define IPN_SIDE_ID_SECURE 1

// BAR0 map, byte offsets inside the 16 KB BAR
`define IPN_BAR0_OFFSET_W 14
`define IPN_BAR0_DB_STATUS 14'h0000
`define IPN_BAR0_DB_MASK 14'h0004
`define IPN_BAR0_DB_RING 14'h0008
`define IPN_BAR0_DROP_COUNT 14'h000C
`define IPN_BAR0_SCRATCH 14'h0100
`define IPN_BAR0_MSIX_TABLE 14'h2000
`define IPN_BAR0_MSIX_PBA 14'h3000
`define IPN_SCRATCHPADS 16
`define IPN_DOORBELLS 32
`define IPN_MSIX_VECTORS 32

// AXI4-Lite
`define IPN_AXI_ADDR_W 16
`define IPN_AXI_DATA_W 32
`define IPN_AXI_RESP_OKAY 2'b00
`define IPN_AXI_RESP_SLVERR 2'b10

// AXI register map, byte offsets
`define IPN_REG_ID 16'h0000
`define IPN_REG_BUILD 16'h0004
`define IPN_REG_COMMIT 16'h0010
`define IPN_REG_COMMIT_STATUS 16'h0014
`define IPN_REG_LOCK 16'h0018
`define IPN_REG_CPL_TIMEOUT 16'h0020
`define IPN_REG_TICK_DIV 16'h0024
`define IPN_REG_PACER_CREDITS 16'h0028
`define IPN_REG_PACER_INTERVAL 16'h002C
`define IPN_REG_CONTAIN_STATUS 16'h0030
`define IPN_REG_CONTAIN_MASK 16'h0034
`define IPN_REG_IRQ_STATUS 16'h0040
`define IPN_REG_IRQ_ENABLE 16'h0044
`define IPN_REG_LOG_STATUS 16'h0050
`define IPN_REG_LOG_POP 16'h0054
`define IPN_REG_TIME_US 16'h0058
`define IPN_REG_LOG_DATA 16'h0060
`define IPN_REG_COUNTERS_HOST 16'h0200
`define IPN_REG_COUNTERS_SECURE 16'h0280
`define IPN_REG_SHADOW_HOST 16'h0400
`define IPN_REG_SHADOW_SECURE 16'h0440
`define IPN_REG_MODE 16'h0480
`define IPN_REG_SECURE_RANGE 16'h0490
`define IPN_REG_LIVE_OFFSET 16'h0400
`define IPN_REG_SEGMENTS_HOST 16'h1000
`define IPN_REG_SEGMENTS_SECURE 16'h1400

// Words of the global register block and of a shadow or live block
`define IPN_GLOBAL_WORDS 32
`define IPN_SET_WORDS 64

// Offsets inside a side's shadow block
`define IPN_SH_DWIN_CTRL 6'h00
`define IPN_SH_DWIN_TARGET_LO 6'h08
`define IPN_SH_DWIN_TARGET_HI 6'h0C
`define IPN_SH_LWIN_CTRL 6'h10

// Window control register fields
`define IPN_WIN_CTRL_ENABLE 0
`define IPN_WIN_CTRL_ALLOW_POSTED 1
`define IPN_WIN_CTRL_ALLOW_NP 2
`define IPN_WIN_CTRL_SIZE_LSB 8

// Counters inside a side's counter block, one 32-bit word each
`define IPN_CNT_W 32
`define IPN_CNT_COUNT 15
`define IPN_CNT_RX_TLP 4'd0
`define IPN_CNT_FWD_POSTED 4'd1
`define IPN_CNT_FWD_NP 4'd2
`define IPN_CNT_DROP_POSTED 4'd3
`define IPN_CNT_UR 4'd4
`define IPN_CNT_CA 4'd5
`define IPN_CNT_MALFORMED 4'd6
`define IPN_CNT_POISONED 4'd7
`define IPN_CNT_UNEXPECTED_CPL 4'd8
`define IPN_CNT_CPL_TIMEOUT 4'd9
`define IPN_CNT_OVERFLOW 4'd10
`define IPN_CNT_OVERFLOW_DROP 4'd11
`define IPN_CNT_RESET_DISCARD 4'd12
`define IPN_CNT_BME_DISCARD 4'd13
`define IPN_CNT_ERR_SENT 4'd14

// Interrupt status bits
`define IPN_IRQ_COMMIT_DONE 0
`define IPN_IRQ_COMMIT_REFUSED 1
`define IPN_IRQ_CONTAINMENT 2
`define IPN_IRQ_LOG_NOT_EMPTY 3
`define IPN_IRQ_LOG_DROPPED 4
`define IPN_IRQ_OVERFLOW_DROP 5
`define IPN_IRQ_ERR_HOST 6
`define IPN_IRQ_ERR_SECURE 7

// Identification
`define IPN_ID_VALUE 32'h49504E31
`define IPN_VERSION 8'd1

// Reset values
`define IPN_CPL_TIMEOUT_RESET 16'd10000
`define IPN_CPL_TIMEOUT_MIN 16'd50
`define IPN_CPL_TIMEOUT_MAX 16'd50000
`define IPN_TICK_DIV_RESET 10'd425
`define IPN_CONTAIN_MASK_RESET 32'h0046_0000

// RAM wrapper
`ifndef IPN_RAM_FLOP_MAX_BITS
`define IPN_RAM_FLOP_MAX_BITS 4096
`endif

`endif
