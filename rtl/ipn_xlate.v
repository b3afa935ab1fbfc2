// Window decode, translation and policy for the requests of one port.
// Every request record from the parser is decided by the decision table in three
// stages: decode and direct-window translation, secure-range compares split into
// halves, then the rule priority and the registered outputs. A record leaves as one
// event plus, as its class needs, one posted record, one register write or one
// non-posted decision, all in the same cycle, so arrival order is kept everywhere.

`include "ipn_defs.vh"

/* verilator lint_off UNUSEDPARAM */
module ipn_xlate #(
    // the top passes the 1-bit IPN_SIDE_* codes
    /* verilator lint_off WIDTHEXPAND */
    parameter integer SIDE          = 0,
    /* verilator lint_on WIDTHEXPAND */
    parameter integer LUT_WINDOW_EN = 1,
    parameter integer DOORBELL_EN   = 1,
    parameter integer READ_PATH_EN  = 1
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,

    // request records from the parser
    input wire                            req_valid,
    input wire                            req_posted,
    input wire [         `IPN_KIND_W-1:0] req_kind,
    input wire [          `IPN_HDR_W-1:0] req_header,
    input wire [         `IPN_ADDR_W-1:0] req_addr,
    input wire [          `IPN_LEN_W-1:0] req_length,
    input wire [           `IPN_BE_W-1:0] req_first_be,
    input wire [           `IPN_BE_W-1:0] req_last_be,
    input wire [          `IPN_RID_W-1:0] req_requester_id,
    input wire [          `IPN_TAG_W-1:0] req_tag,
    input wire [           `IPN_TC_W-1:0] req_tc,
    input wire [         `IPN_ATTR_W-1:0] req_attr,
    input wire [                     1:0] req_at,
    input wire [      `IPN_BAR_HIT_W-1:0] req_bar_hit,
    input wire [                    63:0] req_immediate,
    input wire                            req_poisoned,
    input wire                            req_malformed,
    input wire                            req_has_entry,
    input wire                            req_sender_full,
    input wire [          `IPN_SEQ_W-1:0] req_seq,
    input wire [          `IPN_SEQ_W-1:0] req_stamp,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits,

    // live configuration, two banks
    input wire                                        live_epoch,
    input wire [                                 1:0] dwin_enable,
    input wire [                                 1:0] dwin_allow_posted,
    input wire [                                 1:0] dwin_allow_np,
    input wire [               2*`IPN_WIN_SIZE_W-1:0] dwin_size,
    input wire [                   2*`IPN_ADDR_W-1:0] dwin_target,
    input wire [                                 1:0] lwin_enable,
    input wire [                                 1:0] lwin_allow_posted,
    input wire [                                 1:0] lwin_allow_np,
    input wire [               2*`IPN_WIN_SIZE_W-1:0] lwin_size,
    input wire [                                 1:0] oneway_enable,
    input wire [                                 1:0] oneway_dir,
    input wire [            2*`IPN_SECURE_RANGES-1:0] secure_range_enable,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit,
    input wire                                        lock,
    input wire                                        containment,
    input wire                                        posted_filter,

    // segment table of the lookup-table window, read in the cycle after the request
    output wire                         seg_lookup_en,
    output wire [  `IPN_SEG_ADDR_W-1:0] seg_lookup_addr,
    input  wire                         seg_lookup_valid,
    input  wire [`IPN_SEG_TARGET_W-1:0] seg_lookup_target,

    // own config shadow and the destination port
    input wire [`IPN_ADDR_W-1:0] cfg_bar2_base,
    input wire [`IPN_ADDR_W-1:0] cfg_bar4_base,
    input wire                   dest_in_reset,
    input wire                   dest_bus_master_en,

    // posted records
    output wire                        rec_wr_valid,
    output wire [      `IPN_SEQ_W-1:0] rec_wr_seq,
    output wire [`IPN_PREC_KIND_W-1:0] rec_wr_kind,
    output wire [     `IPN_ADDR_W-1:0] rec_wr_addr,
    output wire [      `IPN_LEN_W-1:0] rec_wr_length,
    output wire [       `IPN_BE_W-1:0] rec_wr_first_be,
    output wire [       `IPN_BE_W-1:0] rec_wr_last_be,
    output wire [       `IPN_TC_W-1:0] rec_wr_tc,
    output wire [     `IPN_ATTR_W-1:0] rec_wr_attr,

    // BAR0 register writes
    output wire                          reg_wr_valid,
    output wire [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset,
    output wire [                  63:0] reg_wr_data,
    output wire [                   7:0] reg_wr_be,

    // non-posted decisions
    output wire                            np_valid,
    output wire [    `IPN_NP_ACTION_W-1:0] np_action,
    output wire [         `IPN_KIND_W-1:0] np_kind,
    output wire [          `IPN_RID_W-1:0] np_requester_id,
    output wire [          `IPN_TAG_W-1:0] np_tag,
    output wire [           `IPN_TC_W-1:0] np_tc,
    output wire [         `IPN_ATTR_W-1:0] np_attr,
    output wire [          `IPN_LEN_W-1:0] np_length,
    output wire [           `IPN_BE_W-1:0] np_first_be,
    output wire [           `IPN_BE_W-1:0] np_last_be,
    output wire [         `IPN_ADDR_W-1:0] np_addr,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits,
    output wire [          `IPN_SEQ_W-1:0] np_stamp,
    output wire                            np_window,
    output wire                            np_epoch,

    // one event per record
    output wire                       ev_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_reason,
    output wire                       ev_posted,
    output wire                       ev_forwarded,
    output wire [     `IPN_HDR_W-1:0] ev_header,
    output wire                       ev_epoch
);

  localparam integer SideBit = SIDE % 2;

  localparam integer RingDw = {18'd0, `IPN_BAR0_DB_RING} >> 2;
  localparam integer ScratchFirstDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;
  localparam integer ScratchLastDw = ScratchFirstDw + `IPN_SCRATCHPADS - 1;

  localparam integer Ranges = `IPN_SECURE_RANGES;
  localparam integer PageHalfWidth = `IPN_PAGE_W / 2;

  // Record fields carried unchanged through the pipeline
  localparam integer RecordWidth = 1 + `IPN_KIND_W + `IPN_HDR_W + `IPN_ADDR_W + `IPN_LEN_W +
      2 * `IPN_BE_W + `IPN_RID_W + `IPN_TAG_W + `IPN_TC_W + `IPN_ATTR_W + 64 + 2 * `IPN_SEQ_W +
      `IPN_TLP_DATA_CRED_W + 1;

  // Decisions taken in the first stage
  localparam integer FlagsWidth = 15;
  localparam integer FlagWindowHit = 4;
  localparam integer SizeMin = {{(32 - `IPN_WIN_SIZE_W) {1'b0}}, `IPN_WIN_SIZE_MIN};
  localparam integer SizeMax = {{(32 - `IPN_WIN_SIZE_W) {1'b0}}, `IPN_WIN_SIZE_MAX};

  integer bit_index;

  // ------------------------------------------------------------------
  // Stage 1: decode and direct window

  wire [`IPN_KIND_W-1:0] entry_kind;
  wire [   RecordWidth-1:0] entry_record;

  // A CAS request gets its own kind, because its completion reports half the payload as
  // the operand size and the parser gives every AtomicOp the same kind
  assign entry_kind = ((req_kind == `IPN_KIND_ATOMIC) && (req_header[28:24] == `IPN_TYPE_CAS)) ?
      `IPN_KIND_ATOMIC_CAS : req_kind;

  assign entry_record = {
    req_posted,
    entry_kind,
    req_header,
    req_addr,
    req_length,
    req_first_be,
    req_last_be,
    req_requester_id,
    req_tag,
    req_tc,
    req_attr,
    req_immediate,
    req_seq,
    req_stamp,
    req_data_credits,
    live_epoch
  };

  // request class checks
  wire entry_memory;
  wire entry_overflow;
  wire entry_malformed;
  wire entry_poisoned;
  wire entry_unsupported;
  wire entry_vendor1;

  assign entry_memory = (req_kind == `IPN_KIND_MWR) || (req_kind == `IPN_KIND_MRD);
  assign entry_overflow = req_posted && !req_has_entry;
  assign entry_malformed = req_malformed || (req_kind == `IPN_KIND_RESERVED);
  assign entry_poisoned = req_poisoned && req_header[30];
  assign entry_unsupported = !entry_memory || (req_at != 2'b00);
  assign entry_vendor1 = (req_kind == `IPN_KIND_MSG_VENDOR1);

  // BAR0 size rule and the DWs a write touches
  wire        entry_bar0;
  wire        entry_bar0_size_ok;
  wire [11:0] entry_first_dw;
  wire [12:0] entry_last_dw;
  wire [10:0] entry_dw_count;
  wire        entry_touches_ring;
  wire        entry_touches_scratch;
  wire        entry_reaches_peer;
  wire        entry_ring;

  assign entry_bar0 = req_bar_hit[`IPN_BAR_HIT_BAR0];
  assign entry_bar0_size_ok = (req_length == 10'd1) || ((req_length == 10'd2) && !req_addr[2]);
  assign entry_first_dw = req_addr[`IPN_BAR0_OFFSET_W-1:2];
  assign entry_dw_count = (req_length == 10'd0) ? 11'd1024 : {1'b0, req_length};
  assign entry_last_dw = {1'b0, entry_first_dw} + {2'b00, entry_dw_count} - 13'd1;
  assign entry_touches_ring = (entry_first_dw <= RingDw[11:0]) && (entry_last_dw >= RingDw[12:0]);
  assign entry_touches_scratch = (entry_first_dw <= ScratchLastDw[11:0]) &&
      (entry_last_dw >= ScratchFirstDw[12:0]);
  assign entry_reaches_peer = req_posted && (entry_touches_ring || entry_touches_scratch);
  // A write that enables no byte of DB_RING rings nothing, so it makes no marker
  assign entry_ring = req_posted && (entry_first_dw == RingDw[11:0]) &&
      (req_first_be != {`IPN_BE_W{1'b0}});

  // live bank of the window and mode
  wire                       entry_window_enable;
  wire [`IPN_WIN_SIZE_W-1:0] entry_window_size;
  wire [    `IPN_ADDR_W-1:0] entry_window_target;
  wire                       entry_allow_posted;
  wire                       entry_allow_np;
  wire                       entry_oneway_enable;
  wire                       entry_oneway_dir;

  assign entry_window_enable = live_epoch ? dwin_enable[1] : dwin_enable[0];
  assign entry_window_size = live_epoch ? dwin_size[2*`IPN_WIN_SIZE_W-1:`IPN_WIN_SIZE_W] :
      dwin_size[`IPN_WIN_SIZE_W-1:0];
  assign entry_window_target = live_epoch ? dwin_target[2*`IPN_ADDR_W-1:`IPN_ADDR_W] :
      dwin_target[`IPN_ADDR_W-1:0];
  assign entry_allow_posted = live_epoch ? dwin_allow_posted[1] : dwin_allow_posted[0];
  assign entry_allow_np = live_epoch ? dwin_allow_np[1] : dwin_allow_np[0];
  assign entry_oneway_enable = live_epoch ? oneway_enable[1] : oneway_enable[0];
  assign entry_oneway_dir = live_epoch ? oneway_dir[1] : oneway_dir[0];

  // direct window hit and translation
  reg  [`IPN_ADDR_W-1:0] entry_window_mask;
  wire                   entry_size_ok;
  wire                   entry_window_hit;
  wire [`IPN_ADDR_W-1:0] entry_translated;

  always @* begin
    for (bit_index = 0; bit_index < `IPN_ADDR_W; bit_index = bit_index + 1) begin
      entry_window_mask[bit_index] = (bit_index >= entry_window_size);
    end
  end

  assign entry_size_ok = (entry_window_size >= `IPN_WIN_SIZE_MIN) &&
      (entry_window_size <= `IPN_WIN_SIZE_MAX);
  assign entry_window_hit = req_bar_hit[`IPN_BAR_HIT_BAR2] && entry_window_enable &&
      entry_size_ok && ~|((req_addr ^ cfg_bar2_base) & entry_window_mask);
  assign entry_translated = (entry_window_target & entry_window_mask) |
      (req_addr & ~entry_window_mask);

  // lookup-table window hit and segment index
  wire                       entry_lut_enable;
  wire [`IPN_WIN_SIZE_W-1:0] entry_lut_size;
  wire                       entry_lut_allow_posted;
  wire                       entry_lut_allow_np;
  reg  [    `IPN_ADDR_W-1:0] entry_lut_mask;
  reg  [ `IPN_SEGMENT_W-1:0] entry_segment;
  wire                       entry_lut_size_ok;
  wire                       entry_lut_hit;

  assign entry_lut_enable = live_epoch ? lwin_enable[1] : lwin_enable[0];
  assign entry_lut_size = live_epoch ? lwin_size[2*`IPN_WIN_SIZE_W-1:`IPN_WIN_SIZE_W] :
      lwin_size[`IPN_WIN_SIZE_W-1:0];
  assign entry_lut_allow_posted = live_epoch ? lwin_allow_posted[1] : lwin_allow_posted[0];
  assign entry_lut_allow_np = live_epoch ? lwin_allow_np[1] : lwin_allow_np[0];

  always @* begin
    for (bit_index = 0; bit_index < `IPN_ADDR_W; bit_index = bit_index + 1) begin
      entry_lut_mask[bit_index] = (bit_index >= entry_lut_size);
    end
  end

  // The segment index is the seven address bits below the window size
  always @* begin
    entry_segment = {`IPN_SEGMENT_W{1'b0}};
    for (bit_index = SizeMin; bit_index <= SizeMax; bit_index = bit_index + 1) begin
      if (entry_lut_size == bit_index[`IPN_WIN_SIZE_W-1:0]) begin
        entry_segment = req_addr[bit_index-1-:`IPN_SEGMENT_W];
      end
    end
  end

  assign entry_lut_size_ok = (entry_lut_size >= `IPN_WIN_SIZE_MIN) &&
      (entry_lut_size <= `IPN_WIN_SIZE_MAX);
  assign entry_lut_hit = (LUT_WINDOW_EN != 0) && req_bar_hit[`IPN_BAR_HIT_BAR4] &&
      entry_lut_enable && entry_lut_size_ok && ~|((req_addr ^ cfg_bar4_base) & entry_lut_mask);

  assign seg_lookup_en = req_valid;
  assign seg_lookup_addr = {live_epoch, entry_segment};

  // One-way roles
  // While a commit enters the mode, the coming receiver's posted requests are already
  // decided as the receiver's, by the filter sampled here with the live mode.
  wire entry_oneway_sender;
  wire entry_oneway_receiver;

  assign entry_oneway_sender = entry_oneway_enable && (entry_oneway_dir == SideBit[0]);
  assign entry_oneway_receiver = (entry_oneway_enable && (entry_oneway_dir != SideBit[0])) ||
      (posted_filter && req_posted);

  wire [FlagsWidth-1:0] entry_flags;

  assign entry_flags = {
    req_sender_full,
    entry_overflow,
    entry_malformed,
    entry_poisoned,
    entry_unsupported,
    entry_vendor1,
    entry_bar0,
    entry_bar0_size_ok,
    entry_reaches_peer,
    entry_ring,
    entry_window_hit,
    entry_allow_posted,
    entry_allow_np,
    entry_oneway_sender,
    entry_oneway_receiver
  };

  reg                       look_valid_reg;
  reg [    RecordWidth-1:0] look_record_reg;
  reg [     FlagsWidth-1:0] look_flags_reg;
  reg [    `IPN_ADDR_W-1:0] look_translated_reg;
  reg                       look_lut_hit_reg;
  reg                       look_lut_allow_posted_reg;
  reg                       look_lut_allow_np_reg;
  reg [`IPN_WIN_SIZE_W-1:0] look_lut_size_reg;
  reg [    `IPN_ADDR_W-1:0] look_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    look_record_reg           <= entry_record;
    look_flags_reg            <= entry_flags;
    look_translated_reg       <= entry_translated;
    look_lut_hit_reg          <= entry_lut_hit;
    look_lut_allow_posted_reg <= entry_lut_allow_posted;
    look_lut_allow_np_reg     <= entry_lut_allow_np;
    look_lut_size_reg         <= entry_lut_size;
    look_addr_reg             <= req_addr;
  end

  // ------------------------------------------------------------------
  // Stage 2: segment translation

  // An invalid segment counts as outside the window. No request can cross a segment,
  // because segments are at least 8 KB and aligned and no request crosses 4 KB.
  reg  [`IPN_ADDR_W-1:0] look_segment_mask;
  wire [`IPN_ADDR_W-1:0] look_segment_target;
  wire [`IPN_ADDR_W-1:0] look_lut_translated;
  wire                   look_lut_window_hit;
  wire [ FlagsWidth-1:0] look_flags;
  wire [`IPN_ADDR_W-1:0] look_translated;

  always @* begin
    for (bit_index = 0; bit_index < `IPN_ADDR_W; bit_index = bit_index + 1) begin
      look_segment_mask[bit_index] = (bit_index + `IPN_SEGMENT_W < look_lut_size_reg);
    end
  end

  assign look_segment_target = {seg_lookup_target, {`IPN_SEG_TARGET_LSB{1'b0}}};
  assign look_lut_translated = (look_segment_target & ~look_segment_mask) |
      (look_addr_reg & look_segment_mask);
  assign look_lut_window_hit = look_lut_hit_reg && seg_lookup_valid;

  // window hit and the policy bits of the window that decoded the request
  assign look_flags = look_lut_hit_reg ?
      {look_flags_reg[FlagsWidth-1:FlagWindowHit+1], look_lut_window_hit,
       look_lut_allow_posted_reg, look_lut_allow_np_reg, look_flags_reg[FlagWindowHit-3:0]} :
      look_flags_reg;
  assign look_translated = look_lut_hit_reg ? look_lut_translated : look_translated_reg;

  reg                   decode_valid_reg;
  reg [RecordWidth-1:0] decode_record_reg;
  reg [ FlagsWidth-1:0] decode_flags_reg;
  reg [`IPN_ADDR_W-1:0] decode_translated_reg;
  reg                   decode_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg <= 1'b0;
    end else begin
      decode_valid_reg <= look_valid_reg;
    end
  end

  always @(posedge clk) begin
    decode_record_reg     <= look_record_reg;
    decode_flags_reg      <= look_flags;
    decode_translated_reg <= look_translated;
    decode_window_reg     <= look_lut_hit_reg;
  end

  // ------------------------------------------------------------------
  // Stage 3: secure-range compares on the translated page

  wire                     decode_epoch;
  wire [  `IPN_PAGE_W-1:0] decode_page;
  wire [PageHalfWidth-1:0] decode_page_high;
  wire [PageHalfWidth-1:0] decode_page_low;

  assign decode_epoch = decode_record_reg[0];
  assign decode_page = decode_translated_reg[`IPN_ADDR_W-1:`IPN_ADDR_W-`IPN_PAGE_W];
  assign decode_page_high = decode_page[`IPN_PAGE_W-1:PageHalfWidth];
  assign decode_page_low = decode_page[PageHalfWidth-1:0];

  // The ranges are read a cycle after entry from the bank the record sampled. That is
  // safe because a commit rewrites a bank only long after it stopped being live.
  // Each 52-bit bound is compared as two 26-bit halves here and combined in the next
  // stage, to keep the carry chain short.
  wire [Ranges-1:0] range_enable;
  wire [Ranges-1:0] range_above_base_high;
  wire [Ranges-1:0] range_equal_base_high;
  wire [Ranges-1:0] range_above_base_low;
  wire [Ranges-1:0] range_below_limit_high;
  wire [Ranges-1:0] range_equal_limit_high;
  wire [Ranges-1:0] range_below_limit_low;

  genvar range;
  generate
    for (range = 0; range < Ranges; range = range + 1) begin : g_range
      wire [`IPN_PAGE_W-1:0] base;
      wire [`IPN_PAGE_W-1:0] limit;

      assign base = decode_epoch ? secure_range_base[(Ranges+range)*`IPN_PAGE_W+:`IPN_PAGE_W] :
          secure_range_base[range*`IPN_PAGE_W+:`IPN_PAGE_W];
      assign limit = decode_epoch ? secure_range_limit[(Ranges+range)*`IPN_PAGE_W+:`IPN_PAGE_W] :
          secure_range_limit[range*`IPN_PAGE_W+:`IPN_PAGE_W];
      assign range_enable[range] = decode_epoch ? secure_range_enable[Ranges+range] :
          secure_range_enable[range];

      assign range_above_base_high[range] = decode_page_high > base[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_equal_base_high[range] = decode_page_high == base[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_above_base_low[range] = decode_page_low >= base[PageHalfWidth-1:0];
      assign range_below_limit_high[range] = decode_page_high < limit[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_equal_limit_high[range] = decode_page_high == limit[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_below_limit_low[range] = decode_page_low <= limit[PageHalfWidth-1:0];
    end
  endgenerate

  reg                   check_valid_reg;
  reg [RecordWidth-1:0] check_record_reg;
  reg [ FlagsWidth-1:0] check_flags_reg;
  reg [`IPN_ADDR_W-1:0] check_translated_reg;
  reg                   check_window_reg;
  reg [     Ranges-1:0] check_range_enable_reg;
  reg [     Ranges-1:0] check_above_base_high_reg;
  reg [     Ranges-1:0] check_equal_base_high_reg;
  reg [     Ranges-1:0] check_above_base_low_reg;
  reg [     Ranges-1:0] check_below_limit_high_reg;
  reg [     Ranges-1:0] check_equal_limit_high_reg;
  reg [     Ranges-1:0] check_below_limit_low_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= decode_valid_reg;
    end
  end

  always @(posedge clk) begin
    check_record_reg           <= decode_record_reg;
    check_flags_reg            <= decode_flags_reg;
    check_translated_reg       <= decode_translated_reg;
    check_window_reg           <= decode_window_reg;
    check_range_enable_reg     <= range_enable;
    check_above_base_high_reg  <= range_above_base_high;
    check_equal_base_high_reg  <= range_equal_base_high;
    check_above_base_low_reg   <= range_above_base_low;
    check_below_limit_high_reg <= range_below_limit_high;
    check_equal_limit_high_reg <= range_equal_limit_high;
    check_below_limit_low_reg  <= range_below_limit_low;
  end

  // ------------------------------------------------------------------
  // Stage 4: rule priority

  wire                            check_posted;
  wire [         `IPN_KIND_W-1:0] check_kind;
  wire [          `IPN_HDR_W-1:0] check_header;
  wire [         `IPN_ADDR_W-1:0] check_addr;
  wire [          `IPN_LEN_W-1:0] check_length;
  wire [           `IPN_BE_W-1:0] check_first_be;
  wire [           `IPN_BE_W-1:0] check_last_be;
  wire [          `IPN_RID_W-1:0] check_requester_id;
  wire [          `IPN_TAG_W-1:0] check_tag;
  wire [           `IPN_TC_W-1:0] check_tc;
  wire [         `IPN_ATTR_W-1:0] check_attr;
  wire [                    63:0] check_immediate;
  wire [          `IPN_SEQ_W-1:0] check_seq;
  wire [          `IPN_SEQ_W-1:0] check_stamp;
  wire [`IPN_TLP_DATA_CRED_W-1:0] check_data_credits;
  wire                            check_epoch;

  assign {check_posted, check_kind, check_header, check_addr, check_length, check_first_be,
          check_last_be, check_requester_id, check_tag, check_tc, check_attr, check_immediate,
          check_seq, check_stamp, check_data_credits, check_epoch} = check_record_reg;

  wire check_sender_full;
  wire check_overflow;
  wire check_malformed;
  wire check_poisoned;
  wire check_unsupported;
  wire check_vendor1;
  wire check_bar0;
  wire check_bar0_size_ok;
  wire check_reaches_peer;
  wire check_ring;
  wire check_window_hit;
  wire check_allow_posted;
  wire check_allow_np;
  wire check_oneway_sender;
  wire check_oneway_receiver;

  assign {check_sender_full, check_overflow, check_malformed, check_poisoned, check_unsupported,
          check_vendor1, check_bar0, check_bar0_size_ok, check_reaches_peer, check_ring,
          check_window_hit, check_allow_posted, check_allow_np, check_oneway_sender,
          check_oneway_receiver} = check_flags_reg;

  wire [Ranges-1:0] check_in_range;
  wire              check_secure_hit;

  assign check_in_range = check_range_enable_reg &
      (check_above_base_high_reg | (check_equal_base_high_reg & check_above_base_low_reg)) &
      (check_below_limit_high_reg | (check_equal_limit_high_reg & check_below_limit_low_reg));
  assign check_secure_hit = (SIDE == {31'd0, `IPN_SIDE_HOST}) && (|check_in_range);

  // doorbell ring bits are the first DW under its byte enables
  wire [31:0] check_ring_bits;

  assign check_ring_bits = check_immediate[31:0] & {{8{check_first_be[3]}}, {8{check_first_be[2]}},
                                                    {8{check_first_be[1]}}, {8{check_first_be[0]}}};

  reg [`IPN_PREC_KIND_W-1:0] decision_rec_kind;
  reg                        decision_reg_wr;
  reg [`IPN_NP_ACTION_W-1:0] decision_np_action;
  reg [ `IPN_ERR_TYPE_W-1:0] decision_err_type;
  reg [   `IPN_REASON_W-1:0] decision_reason;
  reg                        decision_forwarded;
  reg                        decision_read_forward;

  always @* begin
    decision_rec_kind  = `IPN_PREC_SKIP;
    decision_reg_wr    = 1'b0;
    decision_np_action = `IPN_NP_UR;
    decision_err_type  = `IPN_ERR_NONE;
    decision_reason    = `IPN_REASON_NONE;
    decision_forwarded = 1'b0;
    decision_read_forward = 1'b0;

    // The role at the start beat decides, where the room was checked, because a sender's
    // write can still be in the parser when a commit leaves the mode.
    if (check_overflow && !check_sender_full) begin
      decision_err_type = `IPN_ERR_RECEIVER_OVERFLOW;
      decision_reason   = `IPN_REASON_OVERFLOW;
    end else if (check_malformed) begin
      decision_np_action = `IPN_NP_DROP;
      decision_err_type  = `IPN_ERR_MALFORMED;
      decision_reason    = `IPN_REASON_MALFORMED;
    end else if (check_poisoned) begin
      decision_err_type = `IPN_ERR_POISONED;
      decision_reason   = `IPN_REASON_POISONED;
    end else if (check_unsupported) begin  // rule 1
      // vendor defined type 1 messages are dropped without a report
      if (!check_vendor1) begin
        decision_err_type = `IPN_ERR_UNSUPPORTED;
        decision_reason   = `IPN_REASON_UNSUPPORTED_TYPE;
      end
    end else if (check_bar0 && check_oneway_receiver && check_reaches_peer) begin  // rule 2
      decision_reason = `IPN_REASON_ONEWAY_RECEIVER_BAR0;
    end else if (check_bar0) begin  // rule 3
      if (!check_bar0_size_ok) begin
        decision_err_type = `IPN_ERR_UNSUPPORTED;
        decision_reason   = `IPN_REASON_BAR0_SIZE;
      end else if (check_posted) begin
        decision_reg_wr = 1'b1;
        if ((DOORBELL_EN != 0) && check_ring) begin
          decision_rec_kind = `IPN_PREC_DOORBELL;
        end
      end else begin
        decision_np_action = `IPN_NP_BAR0_READ;
      end
    end else if (!check_window_hit) begin  // rule 4
      decision_err_type = `IPN_ERR_UNSUPPORTED;
      decision_reason   = `IPN_REASON_OUTSIDE_WINDOW;
    end else if (!check_posted && check_oneway_sender) begin  // rule 5
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_ONEWAY_SENDER_NP;
    end else if (dest_in_reset || !dest_bus_master_en) begin  // rule 6
      decision_err_type = check_posted ? `IPN_ERR_NONE : `IPN_ERR_UNSUPPORTED;
      decision_reason   = `IPN_REASON_DEST_UNAVAILABLE;
    end else if (check_oneway_receiver || containment) begin  // rule 7
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = check_posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_ONEWAY_OR_CONTAINED;
    end else if (check_posted ? !check_allow_posted : !check_allow_np) begin  // rule 8
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = check_posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_POLICY;
    end else if (check_secure_hit && (!check_posted || lock)) begin  // rule 9
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = check_posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_SECURE_RANGE;
    end else if (check_posted) begin  // rule 10
      decision_rec_kind  = `IPN_PREC_FORWARD;
      decision_forwarded = 1'b1;
    end else if (READ_PATH_EN != 0) begin
      decision_np_action    = `IPN_NP_FORWARD;
      decision_forwarded    = 1'b1;
      decision_read_forward = 1'b1;
    end else begin
      decision_err_type = `IPN_ERR_UNSUPPORTED;
      decision_reason   = `IPN_REASON_NO_READ_PATH;
    end

    // The sender's TLP without an entry is decided as with room, and only what would have
    // been queued is dropped. The error unit counts the drop on the receiving port.
    if (check_overflow && (decision_rec_kind != `IPN_PREC_SKIP)) begin
      decision_err_type  = `IPN_ERR_NONE;
      decision_reason    = `IPN_REASON_OVERFLOW;
      decision_forwarded = 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Output registers

  reg                            rec_wr_valid_reg;
  reg [          `IPN_SEQ_W-1:0] rec_wr_seq_reg;
  reg [    `IPN_PREC_KIND_W-1:0] rec_wr_kind_reg;
  reg [         `IPN_ADDR_W-1:0] rec_wr_addr_reg;
  reg [          `IPN_LEN_W-1:0] rec_wr_length_reg;
  reg [           `IPN_BE_W-1:0] rec_wr_first_be_reg;
  reg [           `IPN_BE_W-1:0] rec_wr_last_be_reg;
  reg [           `IPN_TC_W-1:0] rec_wr_tc_reg;
  reg [         `IPN_ATTR_W-1:0] rec_wr_attr_reg;
  reg                            reg_wr_valid_reg;
  reg [  `IPN_BAR0_OFFSET_W-3:0] reg_wr_offset_reg;
  reg [                    63:0] reg_wr_data_reg;
  reg [                     7:0] reg_wr_be_reg;
  reg                            np_valid_reg;
  reg [    `IPN_NP_ACTION_W-1:0] np_action_reg;
  reg [         `IPN_KIND_W-1:0] np_kind_reg;
  reg [          `IPN_RID_W-1:0] np_requester_id_reg;
  reg [          `IPN_TAG_W-1:0] np_tag_reg;
  reg [           `IPN_TC_W-1:0] np_tc_reg;
  reg [         `IPN_ATTR_W-1:0] np_attr_reg;
  reg [          `IPN_LEN_W-1:0] np_length_reg;
  reg [           `IPN_BE_W-1:0] np_first_be_reg;
  reg [           `IPN_BE_W-1:0] np_last_be_reg;
  reg [         `IPN_ADDR_W-1:0] np_addr_reg;
  reg [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits_reg;
  reg [          `IPN_SEQ_W-1:0] np_stamp_reg;
  reg                            np_epoch_reg;
  reg                            np_window_reg;
  reg                            ev_valid_reg;
  reg [     `IPN_ERR_TYPE_W-1:0] ev_err_type_reg;
  reg [       `IPN_REASON_W-1:0] ev_reason_reg;
  reg                            ev_posted_reg;
  reg                            ev_forwarded_reg;
  reg [          `IPN_HDR_W-1:0] ev_header_reg;
  reg                            ev_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wr_valid_reg <= 1'b0;
      reg_wr_valid_reg <= 1'b0;
      np_valid_reg     <= 1'b0;
      ev_valid_reg     <= 1'b0;
    end else begin
      rec_wr_valid_reg <= check_valid_reg && check_posted && !check_overflow;
      reg_wr_valid_reg <= check_valid_reg && decision_reg_wr;
      np_valid_reg     <= check_valid_reg && !check_posted && (check_kind != `IPN_KIND_RESERVED);
      ev_valid_reg     <= check_valid_reg;
    end
  end

  always @(posedge clk) begin
    rec_wr_seq_reg      <= check_seq;
    rec_wr_kind_reg     <= decision_rec_kind;
    rec_wr_length_reg   <= check_length;
    rec_wr_first_be_reg <= check_first_be;
    rec_wr_last_be_reg  <= check_last_be;
    rec_wr_tc_reg       <= check_tc;
    rec_wr_attr_reg     <= check_attr;
    if (decision_rec_kind == `IPN_PREC_DOORBELL) begin
      rec_wr_addr_reg <= {32'd0, check_ring_bits};
    end else begin
      rec_wr_addr_reg <= check_translated_reg;
    end

    reg_wr_offset_reg <= check_addr[`IPN_BAR0_OFFSET_W-1:2];
    reg_wr_data_reg   <= check_immediate;
    if (check_length == 10'd2) begin
      reg_wr_be_reg <= {check_last_be, check_first_be};
    end else begin
      reg_wr_be_reg <= {4'd0, check_first_be};
    end

    np_action_reg       <= decision_np_action;
    np_kind_reg         <= check_kind;
    np_requester_id_reg <= check_requester_id;
    np_tag_reg          <= check_tag;
    np_tc_reg           <= check_tc;
    np_attr_reg         <= check_attr;
    np_length_reg       <= check_length;
    np_first_be_reg     <= check_first_be;
    np_last_be_reg      <= check_last_be;
    np_data_credits_reg <= check_data_credits;
    np_stamp_reg        <= check_stamp;
    np_epoch_reg        <= check_epoch;
    np_window_reg       <= check_window_reg;
    // A forwarded read goes out with the translated address. The local completer needs
    // the address as received, for BAR0 offsets and lower addresses.
    if (decision_read_forward) begin
      np_addr_reg <= check_translated_reg;
    end else begin
      np_addr_reg <= check_addr;
    end

    ev_err_type_reg  <= decision_err_type;
    ev_reason_reg    <= decision_reason;
    ev_posted_reg    <= check_posted;
    ev_forwarded_reg <= decision_forwarded;
    ev_header_reg    <= check_header;
    ev_epoch_reg     <= check_epoch;
  end

  assign rec_wr_valid    = rec_wr_valid_reg;
  assign rec_wr_seq      = rec_wr_seq_reg;
  assign rec_wr_kind     = rec_wr_kind_reg;
  assign rec_wr_addr     = rec_wr_addr_reg;
  assign rec_wr_length   = rec_wr_length_reg;
  assign rec_wr_first_be = rec_wr_first_be_reg;
  assign rec_wr_last_be  = rec_wr_last_be_reg;
  assign rec_wr_tc       = rec_wr_tc_reg;
  assign rec_wr_attr     = rec_wr_attr_reg;

  assign reg_wr_valid    = reg_wr_valid_reg;
  assign reg_wr_offset   = reg_wr_offset_reg;
  assign reg_wr_data     = reg_wr_data_reg;
  assign reg_wr_be       = reg_wr_be_reg;

  assign np_valid        = np_valid_reg;
  assign np_action       = np_action_reg;
  assign np_kind         = np_kind_reg;
  assign np_requester_id = np_requester_id_reg;
  assign np_tag          = np_tag_reg;
  assign np_tc           = np_tc_reg;
  assign np_attr         = np_attr_reg;
  assign np_length       = np_length_reg;
  assign np_first_be     = np_first_be_reg;
  assign np_last_be      = np_last_be_reg;
  assign np_addr         = np_addr_reg;
  assign np_data_credits = np_data_credits_reg;
  assign np_stamp        = np_stamp_reg;
  assign np_window       = np_window_reg;
  assign np_epoch        = np_epoch_reg;

  assign ev_valid        = ev_valid_reg;
  assign ev_err_type     = ev_err_type_reg;
  assign ev_reason       = ev_reason_reg;
  assign ev_posted       = ev_posted_reg;
  assign ev_forwarded    = ev_forwarded_reg;
  assign ev_header       = ev_header_reg;
  assign ev_epoch        = ev_epoch_reg;

endmodule
