// Window decode, translation and policy for the requests of one port.
// Every request record from the parser is decided by the decision table in four stages:
// decode and direct-window translation with the segment table read, segment translation,
// secure-range compares split into halves, then the rule priority and the registered
// outputs. The lookup-table window, the range compares and the decision are child
// modules, and this module keeps the record moving through the stages.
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
    input wire [      `IPN_REQ_TAG_W-1:0] req_tag,
    input wire [           `IPN_TC_W-1:0] req_tc,
    input wire [         `IPN_ATTR_W-1:0] req_attr,
    input wire [                     1:0] req_at,
    input wire [      `IPN_BAR_HIT_W-1:0] req_bar_hit,
    input wire [                    63:0] req_immediate,
    input wire                            req_poisoned,
    input wire                            req_malformed,
    input wire                            req_has_entry,
    input wire                            req_sender_full,
    input wire                            req_sender,
    input wire                            req_np_overflow,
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
    input wire                                        peer_posted_filter,

    // nothing of this port queued ahead in its own posted queue or on its way there
    input wire records_clear,

    // a posted BAR0 write in the last three stages
    output wire bar0_write_pending,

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
    output wire                          rec_wr_valid,
    output wire [        `IPN_SEQ_W-1:0] rec_wr_seq,
    output wire [  `IPN_PREC_KIND_W-1:0] rec_wr_kind,
    output wire [       `IPN_ADDR_W-1:0] rec_wr_addr,
    output wire [        `IPN_LEN_W-1:0] rec_wr_length,
    output wire [         `IPN_BE_W-1:0] rec_wr_first_be,
    output wire [         `IPN_BE_W-1:0] rec_wr_last_be,
    output wire [         `IPN_TC_W-1:0] rec_wr_tc,
    output wire [       `IPN_ATTR_W-1:0] rec_wr_attr,
    output wire [`IPN_BAR0_OFFSET_W-3:0] rec_wr_offset,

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
    output wire [      `IPN_REQ_TAG_W-1:0] np_tag,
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
  localparam integer OffsetDwWidth = `IPN_BAR0_OFFSET_W - 2;
  localparam integer RingReachWidth = $clog2(RingDw + 1);
  localparam integer ScratchReachWidth = $clog2(ScratchLastDw + 1);

  localparam integer Ranges = `IPN_SECURE_RANGES;

  // Record fields carried unchanged through the pipeline
  localparam integer RecordWidth = 1 + `IPN_KIND_W + `IPN_HDR_W + `IPN_ADDR_W + `IPN_LEN_W +
      2 * `IPN_BE_W + `IPN_RID_W + `IPN_REQ_TAG_W + `IPN_TC_W + `IPN_ATTR_W + 64 + 2 * `IPN_SEQ_W +
      `IPN_TLP_DATA_CRED_W + 1;

  // Decisions taken in the first stage
  localparam integer FlagsWidth = 16;
  localparam integer FlagWindowHit = 4;
  localparam integer FlagBar0 = 8;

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
  wire entry_started_sender;
  wire entry_sender_full;
  wire entry_overflow;
  wire entry_malformed;
  wire entry_poisoned;
  wire entry_unsupported;
  wire entry_vendor1;

  assign entry_memory = (req_kind == `IPN_KIND_MWR) || (req_kind == `IPN_KIND_MRD);
  // The entry bits of a posted record carry the receiver's room, so a non-posted record
  // reads only its own overflow flag
  assign entry_started_sender = req_posted && req_sender;
  assign entry_sender_full = req_posted && req_sender_full;
  assign entry_overflow = req_posted ? !req_has_entry : req_np_overflow;
  assign entry_malformed = req_malformed || (req_kind == `IPN_KIND_RESERVED);
  assign entry_poisoned = req_poisoned && req_header[30];
  assign entry_unsupported = !entry_memory || (req_at != 2'b00);
  assign entry_vendor1 = (req_kind == `IPN_KIND_MSG_VENDOR1);

  // BAR0 size rule and the DWs a write touches
  wire                       entry_bar0;
  wire                       entry_bar0_size_ok;
  wire [  OffsetDwWidth-1:0] entry_first_dw;
  wire                       entry_ring_long;
  wire [   RingReachWidth:0] entry_ring_end;
  wire                       entry_scratch_long;
  wire [ScratchReachWidth:0] entry_scratch_end;
  wire                       entry_touches_ring;
  wire                       entry_touches_scratch;
  wire                       entry_reaches_peer;
  wire                       entry_ring;

  assign entry_bar0 = req_bar_hit[`IPN_BAR_HIT_BAR0];
  assign entry_bar0_size_ok = (req_length == 10'd1) || ((req_length == 10'd2) && !req_addr[2]);
  assign entry_first_dw = req_addr[`IPN_BAR0_OFFSET_W-1:2];

  // A write touches a DW range when it starts at or below the range's last DW and ends past
  // its first. We add only the low bits of the first DW and the length, because the full
  // last-DW sum and its compares were the slowest path behind the parser's record select.
  // A start at or below the last DW fits these bits, and a write of more DWs than they
  // count (a length of 0 is 1024) passes the range anyway.
  assign entry_ring_long = (req_length == 10'd0) || (req_length[`IPN_LEN_W-1:RingReachWidth] != 0);
  assign entry_ring_end = {1'b0, entry_first_dw[RingReachWidth-1:0]} +
      {1'b0, req_length[RingReachWidth-1:0]};
  assign entry_touches_ring = (entry_first_dw <= RingDw[OffsetDwWidth-1:0]) &&
      (entry_ring_long || (entry_ring_end > RingDw[RingReachWidth:0]));

  assign entry_scratch_long = (req_length == 10'd0) ||
      (req_length[`IPN_LEN_W-1:ScratchReachWidth] != 0);
  assign entry_scratch_end = {1'b0, entry_first_dw[ScratchReachWidth-1:0]} +
      {1'b0, req_length[ScratchReachWidth-1:0]};
  assign entry_touches_scratch = (entry_first_dw <= ScratchLastDw[OffsetDwWidth-1:0]) &&
      (entry_scratch_long || (entry_scratch_end > ScratchFirstDw[ScratchReachWidth:0]));

  assign entry_reaches_peer = req_posted && (entry_touches_ring || entry_touches_scratch);
  // A write that enables no byte of DB_RING rings nothing, so it makes no marker
  assign entry_ring = req_posted && (entry_first_dw == RingDw[OffsetDwWidth-1:0]) &&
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

  // lookup-table window, whose result arrives with the record in the next stage
  wire                   look_lut_hit;
  wire                   look_lut_window_hit;
  wire                   look_lut_allow_posted;
  wire                   look_lut_allow_np;
  wire [`IPN_ADDR_W-1:0] look_lut_translated;

  ipn_xlate_lut #(
      .LUT_WINDOW_EN(LUT_WINDOW_EN)
  ) u_lut (
      .clk              (clk),
      .req_valid        (req_valid),
      .req_addr         (req_addr),
      .req_bar4_hit     (req_bar_hit[`IPN_BAR_HIT_BAR4]),
      .live_epoch       (live_epoch),
      .lwin_enable      (lwin_enable),
      .lwin_allow_posted(lwin_allow_posted),
      .lwin_allow_np    (lwin_allow_np),
      .lwin_size        (lwin_size),
      .cfg_bar4_base    (cfg_bar4_base),
      .seg_lookup_en    (seg_lookup_en),
      .seg_lookup_addr  (seg_lookup_addr),
      .seg_lookup_valid (seg_lookup_valid),
      .seg_lookup_target(seg_lookup_target),
      .look_hit         (look_lut_hit),
      .look_window_hit  (look_lut_window_hit),
      .look_allow_posted(look_lut_allow_posted),
      .look_allow_np    (look_lut_allow_np),
      .look_translated  (look_lut_translated)
  );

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
    entry_started_sender,
    entry_sender_full,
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

  reg                   look_valid_reg;
  reg [RecordWidth-1:0] look_record_reg;
  reg [ FlagsWidth-1:0] look_flags_reg;
  reg [`IPN_ADDR_W-1:0] look_translated_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    look_record_reg     <= entry_record;
    look_flags_reg      <= entry_flags;
    look_translated_reg <= entry_translated;
  end

  // ------------------------------------------------------------------
  // Stage 2: segment translation

  wire [ FlagsWidth-1:0] look_flags;
  wire [`IPN_ADDR_W-1:0] look_translated;

  // window hit and the policy bits of the window that decoded the request
  assign look_flags = look_lut_hit ?
      {look_flags_reg[FlagsWidth-1:FlagWindowHit+1], look_lut_window_hit,
       look_lut_allow_posted, look_lut_allow_np, look_flags_reg[FlagWindowHit-3:0]} :
      look_flags_reg;
  assign look_translated = look_lut_hit ? look_lut_translated : look_translated_reg;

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
    decode_window_reg     <= look_lut_hit;
  end

  // ------------------------------------------------------------------
  // Stage 3: secure-range compares on the translated page

  wire [Ranges-1:0] check_in_range;

  ipn_xlate_ranges u_ranges (
      .clk                (clk),
      .decode_epoch       (decode_record_reg[0]),
      .decode_page        (decode_translated_reg[`IPN_ADDR_W-1:`IPN_ADDR_W-`IPN_PAGE_W]),
      .secure_range_enable(secure_range_enable),
      .secure_range_base  (secure_range_base),
      .secure_range_limit (secure_range_limit),
      .check_in_range     (check_in_range)
  );

  reg                   check_valid_reg;
  reg [RecordWidth-1:0] check_record_reg;
  reg [ FlagsWidth-1:0] check_flags_reg;
  reg [`IPN_ADDR_W-1:0] check_translated_reg;
  reg                   check_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= decode_valid_reg;
    end
  end

  always @(posedge clk) begin
    check_record_reg     <= decode_record_reg;
    check_flags_reg      <= decode_flags_reg;
    check_translated_reg <= decode_translated_reg;
    check_window_reg     <= decode_window_reg;
  end

  // ------------------------------------------------------------------
  // Stage 4: rule priority and outputs

  wire                            check_posted;
  wire [         `IPN_KIND_W-1:0] check_kind;
  wire [          `IPN_HDR_W-1:0] check_header;
  wire [         `IPN_ADDR_W-1:0] check_addr;
  wire [          `IPN_LEN_W-1:0] check_length;
  wire [           `IPN_BE_W-1:0] check_first_be;
  wire [           `IPN_BE_W-1:0] check_last_be;
  wire [          `IPN_RID_W-1:0] check_requester_id;
  wire [      `IPN_REQ_TAG_W-1:0] check_tag;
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

  wire check_started_sender;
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

  assign {check_started_sender, check_sender_full, check_overflow, check_malformed,
          check_poisoned, check_unsupported, check_vendor1, check_bar0, check_bar0_size_ok,
          check_reaches_peer, check_ring, check_window_hit, check_allow_posted, check_allow_np,
          check_oneway_sender, check_oneway_receiver} = check_flags_reg;

  wire check_secure_hit;

  assign check_secure_hit = (SIDE == {31'd0, `IPN_SIDE_HOST}) && (|check_in_range);

  // Register writes at the decision
  // A BAR0 register write normally waits in the port's queue as a record. It takes effect
  // when decided while the live set, not the TLP's own epoch copy, has one-way mode on, and
  // for a TLP that arrived as the live sender, so the writes of a port stay in order across
  // an exit. While an entry filters it also takes effect at once when nothing of its port
  // is ahead in the queue, where it would reach the head in any case. The receiver's queue
  // then stays clear once it is, because its writes toward the sender are dropped.
  wire decide_oneway_live;
  wire decide_registers_now;

  assign decide_oneway_live = live_epoch ? oneway_enable[1] : oneway_enable[0];
  assign decide_registers_now = decide_oneway_live || check_started_sender ||
      ((posted_filter || peer_posted_filter) && records_clear);

  // The flip of an entry is taken two cycles after its condition, so the new sender's
  // BAR0 writes that can still be decided under the old live set hold it
  assign bar0_write_pending =
      (look_valid_reg && look_record_reg[RecordWidth-1] && look_flags_reg[FlagBar0]) ||
      (decode_valid_reg && decode_record_reg[RecordWidth-1] && decode_flags_reg[FlagBar0]) ||
      (check_valid_reg && check_posted && check_bar0);

  ipn_xlate_decide #(
      .DOORBELL_EN (DOORBELL_EN),
      .READ_PATH_EN(READ_PATH_EN)
  ) u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .check_valid          (check_valid_reg),
      .check_posted         (check_posted),
      .check_kind           (check_kind),
      .check_header         (check_header),
      .check_addr           (check_addr),
      .check_length         (check_length),
      .check_first_be       (check_first_be),
      .check_last_be        (check_last_be),
      .check_requester_id   (check_requester_id),
      .check_tag            (check_tag),
      .check_tc             (check_tc),
      .check_attr           (check_attr),
      .check_immediate      (check_immediate),
      .check_seq            (check_seq),
      .check_stamp          (check_stamp),
      .check_data_credits   (check_data_credits),
      .check_epoch          (check_epoch),
      .check_translated     (check_translated_reg),
      .check_window         (check_window_reg),
      .registers_now        (decide_registers_now),
      .check_sender_full    (check_sender_full),
      .check_overflow       (check_overflow),
      .check_malformed      (check_malformed),
      .check_poisoned       (check_poisoned),
      .check_unsupported    (check_unsupported),
      .check_vendor1        (check_vendor1),
      .check_bar0           (check_bar0),
      .check_bar0_size_ok   (check_bar0_size_ok),
      .check_reaches_peer   (check_reaches_peer),
      .check_ring           (check_ring),
      .check_window_hit     (check_window_hit),
      .check_allow_posted   (check_allow_posted),
      .check_allow_np       (check_allow_np),
      .check_oneway_sender  (check_oneway_sender),
      .check_oneway_receiver(check_oneway_receiver),
      .check_secure_hit     (check_secure_hit),
      .lock                 (lock),
      .containment          (containment),
      .dest_in_reset        (dest_in_reset),
      .dest_bus_master_en   (dest_bus_master_en),
      .rec_wr_valid         (rec_wr_valid),
      .rec_wr_seq           (rec_wr_seq),
      .rec_wr_kind          (rec_wr_kind),
      .rec_wr_addr          (rec_wr_addr),
      .rec_wr_length        (rec_wr_length),
      .rec_wr_first_be      (rec_wr_first_be),
      .rec_wr_last_be       (rec_wr_last_be),
      .rec_wr_tc            (rec_wr_tc),
      .rec_wr_attr          (rec_wr_attr),
      .rec_wr_offset        (rec_wr_offset),
      .reg_wr_valid         (reg_wr_valid),
      .reg_wr_offset        (reg_wr_offset),
      .reg_wr_data          (reg_wr_data),
      .reg_wr_be            (reg_wr_be),
      .np_valid             (np_valid),
      .np_action            (np_action),
      .np_kind              (np_kind),
      .np_requester_id      (np_requester_id),
      .np_tag               (np_tag),
      .np_tc                (np_tc),
      .np_attr              (np_attr),
      .np_length            (np_length),
      .np_first_be          (np_first_be),
      .np_last_be           (np_last_be),
      .np_addr              (np_addr),
      .np_data_credits      (np_data_credits),
      .np_stamp             (np_stamp),
      .np_window            (np_window),
      .np_epoch             (np_epoch),
      .ev_valid             (ev_valid),
      .ev_err_type          (ev_err_type),
      .ev_reason            (ev_reason),
      .ev_posted            (ev_posted),
      .ev_forwarded         (ev_forwarded),
      .ev_header            (ev_header),
      .ev_epoch             (ev_epoch)
  );

endmodule
