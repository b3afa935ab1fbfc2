// Ingress parser of one port.
// We register each RX beat, decode the header on the start beat, reserve posted space
// in the same cycle and check the TLP as its beats pass. Posted payload is realigned to
// DW lane 0 of 64-byte rows and written one row per cycle, with one spare row register
// for the end beats that complete two rows. Request and completion records wait in
// small FIFOs (ipn_rx_records) so that a truncated TLP and a new single-beat TLP can end
// in one cycle.

`include "ipn_defs.vh"

module ipn_rx_parser (
    input wire clk,
    input wire rst_n,

    input  wire [   `IPN_DATA_W-1:0] s_rx_data,
    input  wire                      s_rx_valid,
    output wire                      s_rx_ready,
    input  wire                      rx_hold,
    input  wire                      s_rx_sop,
    input  wire                      s_rx_eop,
    input  wire [     `IPN_BV_W-1:0] s_rx_byte_valid,
    input  wire [`IPN_BAR_HIT_W-1:0] s_rx_bar_hit,
    input  wire                      s_rx_poison,
    input  wire [    `IPN_MPS_W-1:0] cfg_mps,
    input  wire                      oneway_sender,

    output wire                            alloc_valid,
    output wire                            alloc_sender,
    output wire [     `IPN_MAX_ROWS_W-1:0] alloc_rows,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits,
    input  wire                            alloc_ok,
    input  wire [          `IPN_SEQ_W-1:0] alloc_seq,
    input  wire [       `IPN_PQ_ROW_W-1:0] alloc_row,
    input  wire [          `IPN_SEQ_W-1:0] posted_arrival_count,

    output wire                     pay_wr_valid,
    output wire [`IPN_PQ_ROW_W-1:0] pay_wr_row,
    output wire [  `IPN_DATA_W-1:0] pay_wr_data,

    output wire                            req_valid,
    output wire                            req_posted,
    output wire [         `IPN_KIND_W-1:0] req_kind,
    output wire [          `IPN_HDR_W-1:0] req_header,
    output wire [         `IPN_ADDR_W-1:0] req_addr,
    output wire [          `IPN_LEN_W-1:0] req_length,
    output wire [           `IPN_BE_W-1:0] req_first_be,
    output wire [           `IPN_BE_W-1:0] req_last_be,
    output wire [          `IPN_RID_W-1:0] req_requester_id,
    output wire [      `IPN_REQ_TAG_W-1:0] req_tag,
    output wire [           `IPN_TC_W-1:0] req_tc,
    output wire [         `IPN_ATTR_W-1:0] req_attr,
    output wire [                     1:0] req_at,
    output wire [      `IPN_BAR_HIT_W-1:0] req_bar_hit,
    output wire [                    63:0] req_immediate,
    output wire                            req_poisoned,
    output wire                            req_malformed,
    output wire                            req_has_entry,
    output wire                            req_sender_full,
    output wire                            req_sender,
    output wire                            req_np_overflow,
    output wire [          `IPN_SEQ_W-1:0] req_seq,
    output wire [       `IPN_PQ_ROW_W-1:0] req_row,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits,
    output wire [          `IPN_SEQ_W-1:0] req_stamp,

    output wire                  cpl_valid,
    output wire [`IPN_HDR_W-1:0] cpl_header,
    output wire                  cpl_poisoned,
    output wire                  cpl_malformed,
    output wire [`IPN_SEQ_W-1:0] cpl_stamp,

    output wire                   cpl_beat_valid,
    output wire                   cpl_beat_sop,
    output wire                   cpl_beat_eop,
    output wire [`IPN_DATA_W-1:0] cpl_beat_data,
    output wire [  `IPN_BV_W-1:0] cpl_beat_byte_valid,

    output wire                            rx_posted_valid,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    output wire                            rx_posted_queued,
    output wire                            rx_np_valid,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits,
    input  wire                            rx_np_room
);

  localparam integer CarryWidth = `IPN_DATA_W - 3 * 32;
  localparam integer CountWidth = `IPN_LEN_W + 1;
  localparam integer PageDwWidth = `IPN_ADDR_W - `IPN_PAGE_W - 2;
  localparam integer CappedWidth = $clog2(`IPN_MAX_PAYLOAD_DW) + 1;
  localparam integer RowLaneWidth = $clog2(`IPN_DW_PER_BEAT);
  localparam integer BeatDwWidth = RowLaneWidth + 1;
  localparam reg [CountWidth:0] PageDws = 1 << PageDwWidth;
  localparam reg [CountWidth-1:0] MaxPayloadDw = `IPN_MAX_PAYLOAD_DW;
  localparam reg [CountWidth-1:0] HalfPayloadDw = `IPN_MAX_PAYLOAD_DW / 2;
  localparam reg [CountWidth-1:0] Header4Dws = 4;
  localparam reg [CountWidth-1:0] Header3Dws = 3;
  localparam reg [CountWidth:0] BeatDws = `IPN_DW_PER_BEAT;
  localparam reg [`IPN_LEN_W-1:0] OneDw = 1;
  localparam integer IndexWidth = 3;
  localparam integer IdWidth = 3;
  localparam integer IndexLimit = 5;
  localparam integer IndexPad = `IPN_PQ_ROW_W - IndexWidth;

  // Request record layout inside the FIFO
  localparam integer RecId = 0;
  localparam integer RecStamp = RecId + IdWidth;
  localparam integer RecCredits = RecStamp + `IPN_SEQ_W;
  localparam integer RecRow = RecCredits + `IPN_TLP_DATA_CRED_W;
  localparam integer RecSeq = RecRow + `IPN_PQ_ROW_W;
  localparam integer RecEntry = RecSeq + `IPN_SEQ_W;
  localparam integer RecMalformed = RecEntry + 1;
  localparam integer RecPoisoned = RecMalformed + 1;
  localparam integer RecImmediate = RecPoisoned + 1;
  localparam integer RecBarHit = RecImmediate + 64;
  localparam integer RecHeader = RecBarHit + `IPN_BAR_HIT_W;
  localparam integer RecKind = RecHeader + `IPN_HDR_W;
  localparam integer RecPosted = RecKind + `IPN_KIND_W;
  localparam integer RecSenderFull = RecPosted + 1;
  localparam integer RecNpOverflow = RecSenderFull + 1;
  localparam integer RecSender = RecNpOverflow + 1;
  localparam integer RecWidth = RecSender + 1;

  // Completion record layout
  localparam integer CplRecMalformed = 0;
  localparam integer CplRecPoisoned = 1;
  localparam integer CplRecStamp = 2;
  localparam integer CplRecHeader = CplRecStamp + `IPN_SEQ_W;
  localparam integer CplRecWidth = CplRecHeader + 3 * 32;

  integer                      i;

  // Input register
  reg                          in_valid_reg;
  reg                          in_sop_reg;
  reg                          in_eop_reg;
  reg     [   `IPN_DATA_W-1:0] in_data_reg;
  reg     [     `IPN_BV_W-1:0] in_bv_reg;
  reg     [`IPN_BAR_HIT_W-1:0] in_bar_hit_reg;
  reg                          in_poison_reg;
  reg                          in_mps256_reg;

  // A commit that makes the port the one-way sender may hold the stream until its flip. The
  // hold waits for the end beat of a TLP already started, because the record of a TLP is
  // written only after its end beat and the flip waits for the records ahead of it.
  reg                          stream_open_reg;
  wire                         holding;

  assign holding = rx_hold & ~stream_open_reg;
  assign s_rx_ready = rst_n & ~holding;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg    <= 1'b0;
      stream_open_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_rx_valid && !holding;
      if (s_rx_valid && !holding) begin
        stream_open_reg <= ~s_rx_eop;
      end
    end
  end

  always @(posedge clk) begin
    in_sop_reg     <= s_rx_sop;
    in_eop_reg     <= s_rx_eop;
    in_data_reg    <= s_rx_data;
    in_bv_reg      <= s_rx_byte_valid;
    in_bar_hit_reg <= s_rx_bar_hit;
    in_poison_reg  <= s_rx_poison;
    in_mps256_reg  <= (cfg_mps != `IPN_MPS_128);
  end

  // Open TLP context
  reg                             ctx_open_reg;
  reg                             ctx_cpl_reg;
  reg                             ctx_posted_reg;
  reg  [         `IPN_KIND_W-1:0] ctx_kind_reg;
  reg                             ctx_hdr4_reg;
  reg                             ctx_with_data_reg;
  reg  [          `IPN_HDR_W-1:0] ctx_header_reg;
  reg  [      `IPN_BAR_HIT_W-1:0] ctx_bar_hit_reg;
  reg  [                    63:0] ctx_immediate_reg;
  reg  [          CountWidth-1:0] ctx_expected_reg;
  reg  [          CountWidth-1:0] ctx_count_reg;
  reg                             ctx_malformed_reg;
  reg                             ctx_poison_reg;
  reg                             ctx_entry_reg;
  reg                             ctx_sender_full_reg;
  reg                             ctx_sender_reg;
  reg                             ctx_np_overflow_reg;
  reg  [          `IPN_SEQ_W-1:0] ctx_seq_reg;
  reg  [       `IPN_PQ_ROW_W-1:0] ctx_row_reg;
  reg  [     `IPN_MAX_ROWS_W-1:0] ctx_rows_reg;
  reg  [`IPN_TLP_DATA_CRED_W-1:0] ctx_credits_reg;
  reg  [          `IPN_SEQ_W-1:0] ctx_stamp_reg;
  reg  [             IdWidth-1:0] ctx_id_reg;
  reg  [          IndexWidth-1:0] ctx_index_reg;
  reg  [          CarryWidth-1:0] ctx_carry_reg;
  reg  [             IdWidth-1:0] id_reg;

  // Beat classification
  wire                            beat_valid = in_valid_reg & rst_n;
  wire                            beat_start = beat_valid & in_sop_reg;
  wire                            beat_cont = beat_valid & ~in_sop_reg & ctx_open_reg;
  wire                            beat_end = (beat_start | beat_cont) & in_eop_reg;
  wire                            truncate = beat_start & ctx_open_reg;

  // Header fields of a start beat
  wire [                    31:0] dw0 = in_data_reg[31:0];
  wire [                    31:0] dw1 = in_data_reg[63:32];
  wire [                    31:0] dw2 = in_data_reg[95:64];
  wire [                    31:0] dw3 = in_data_reg[127:96];
  wire [                     2:0] fmt = dw0[31:29];
  wire [                     4:0] tlp_type = dw0[28:24];
  wire                            hdr4 = fmt[0];
  wire                            with_data = fmt[1];
  wire                            digest = dw0[15];
  wire                            header_ep = dw0[14];
  wire [          `IPN_LEN_W-1:0] length = dw0[9:0];
  wire [          CountWidth-1:0] length_dw = {length == {`IPN_LEN_W{1'b0}}, length};
  wire [           `IPN_BE_W-1:0] first_be = dw1[3:0];
  wire [           `IPN_BE_W-1:0] last_be = dw1[7:4];
  wire [         PageDwWidth-1:0] addr_dw = hdr4 ? dw3[PageDwWidth+1:2] : dw2[PageDwWidth+1:2];

  // Kind decode
  reg  [         `IPN_KIND_W-1:0] new_kind;

  always @(*) begin
    new_kind = `IPN_KIND_RESERVED;
    if (!fmt[2]) begin
      case (tlp_type)
        `IPN_TYPE_MEM: new_kind = with_data ? `IPN_KIND_MWR : `IPN_KIND_MRD;
        `IPN_TYPE_MEM_LOCKED: if (!with_data) new_kind = `IPN_KIND_MRD_LOCKED;
        `IPN_TYPE_IO: if (!hdr4) new_kind = with_data ? `IPN_KIND_IO_WR : `IPN_KIND_IO_RD;
        `IPN_TYPE_CFG0, `IPN_TYPE_CFG1:
        if (!hdr4) new_kind = with_data ? `IPN_KIND_CFG_WR : `IPN_KIND_CFG_RD;
        `IPN_TYPE_CPL, `IPN_TYPE_CPL_LOCKED: if (!hdr4) new_kind = `IPN_KIND_CPL;
        `IPN_TYPE_FETCH_ADD, `IPN_TYPE_SWAP, `IPN_TYPE_CAS:
        if (with_data) new_kind = `IPN_KIND_ATOMIC;
        default: begin
          // Message routing codes 110 and 111 are reserved
          if (tlp_type[4:3] == `IPN_TYPE_MSG_PREFIX && tlp_type[2:1] != 2'b11 && hdr4) begin
            new_kind = (dw1[7:0] == `IPN_MSG_VENDOR_TYPE1) ? `IPN_KIND_MSG_VENDOR1 : `IPN_KIND_MSG;
          end
        end
      endcase
    end
  end

  wire new_posted = (new_kind == `IPN_KIND_MWR) | (new_kind == `IPN_KIND_MSG) |
      (new_kind == `IPN_KIND_MSG_VENDOR1);
  wire new_cpl = (new_kind == `IPN_KIND_CPL);
  wire new_np = ~new_posted & ~new_cpl & (new_kind != `IPN_KIND_RESERVED);
  wire new_memory = (new_kind == `IPN_KIND_MWR) | (new_kind == `IPN_KIND_MRD) |
      (new_kind == `IPN_KIND_MRD_LOCKED);

  // Checks known at the start beat
  wire [CountWidth:0] page_end = {{(CountWidth + 1 - PageDwWidth) {1'b0}}, addr_dw} +
      {1'b0, length_dw};
  wire crosses_page = new_memory & (page_end > PageDws);
  wire bad_be = new_memory & ((length == OneDw) ? (last_be != {`IPN_BE_W{1'b0}}) :
      (first_be == {`IPN_BE_W{1'b0}} || last_be == {`IPN_BE_W{1'b0}}));
  wire over_mps = with_data & (length_dw > (in_mps256_reg ? MaxPayloadDw : HalfPayloadDw));
  wire new_malformed = (new_kind == `IPN_KIND_RESERVED) | crosses_page | bad_be | over_mps;
  wire [CountWidth-1:0] new_expected = (hdr4 ? Header4Dws : Header3Dws) +
      {{(CountWidth - 1) {1'b0}}, digest} + (with_data ? length_dw : {CountWidth{1'b0}});

  // Posted space
  wire [CappedWidth-1:0] capped_dw = (length_dw > MaxPayloadDw) ? MaxPayloadDw[CappedWidth-1:0] :
      length_dw[CappedWidth-1:0];
  wire [`IPN_MAX_ROWS_W-1:0] row_count = capped_dw[CappedWidth-1:RowLaneWidth] +
      {{(`IPN_MAX_ROWS_W - 1) {1'b0}}, capped_dw[RowLaneWidth-1:0] != 0};
  wire [`IPN_TLP_DATA_CRED_W-1:0] credit_count = length_dw[CountWidth-1:2] +
      {{(`IPN_TLP_DATA_CRED_W - 1) {1'b0}}, length_dw[1:0] != 2'd0};
  wire [`IPN_TLP_DATA_CRED_W-1:0] new_credits = with_data ? credit_count :
      {`IPN_TLP_DATA_CRED_W{1'b0}};
  wire [`IPN_MAX_ROWS_W-1:0] new_rows = with_data ? row_count : {`IPN_MAX_ROWS_W{1'b0}};
  wire new_entry = new_posted & alloc_ok;

  // A one-way sender's TLP without room is decided by the table, also when the mode has
  // ended by the time it reaches the translator, so the role is taken with the room.
  wire new_sender_full = new_posted & ~alloc_ok & oneway_sender;

  // The role at the start beat also decides when the sender's register writes take effect
  wire new_sender = new_posted & oneway_sender;

  assign alloc_valid = beat_start & new_posted;
  assign alloc_rows = new_rows;
  assign alloc_data_credits = new_credits;
  assign rx_posted_valid = alloc_valid;
  assign rx_posted_data_credits = new_credits;

  // Any other TLP without room is a receiver overflow, whose credits the queue holds and
  // releases behind the earlier records, as it would the record of a dropped TLP. Only the
  // sender's come back from the pacer alone.
  assign alloc_sender = oneway_sender;
  assign rx_posted_queued = new_posted & ~new_sender_full;

  // A non-posted request beyond our credits is a receiver overflow, of the sender too,
  // because its count moves only with its own requests and their releases. The flag has a
  // record bit of its own, because the entry bit of a posted record carries the room that
  // the receiver drains, and the commit hold must not read that.
  wire new_np_overflow = new_np & ~rx_np_room;

  assign rx_np_valid = beat_start & new_np;
  assign rx_np_data_credits = new_credits;

  // Immediate payload
  wire [15:0] lane_valid;

  genvar lane;
  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_lane
      assign lane_valid[lane] = in_bv_reg[4*lane];
    end
  endgenerate

  wire [31:0] payload_dw0 = hdr4 ? in_data_reg[159:128] : in_data_reg[127:96];
  wire [31:0] payload_dw1 = hdr4 ? in_data_reg[191:160] : in_data_reg[159:128];
  wire payload_dw0_valid = with_data & (hdr4 ? lane_valid[4] : lane_valid[3]);
  wire payload_dw1_valid = with_data & (length != OneDw) & (hdr4 ? lane_valid[5] : lane_valid[4]);
  wire [63:0] new_immediate = {
    payload_dw1_valid ? payload_dw1 : 32'd0, payload_dw0_valid ? payload_dw0 : 32'd0
  };

  // Byte-valid rules
  reg bv_granular;
  reg bv_contiguous;
  reg [BeatDwWidth-1:0] beat_dws;

  always @(*) begin
    bv_granular   = 1'b1;
    bv_contiguous = lane_valid[0];
    beat_dws      = {BeatDwWidth{1'b0}};
    for (i = 0; i < 16; i = i + 1) begin
      if (in_bv_reg[4*i+:4] != 4'h0 && in_bv_reg[4*i+:4] != 4'hF) bv_granular = 1'b0;
      if (i > 0 && lane_valid[i] && !lane_valid[i-1]) bv_contiguous = 1'b0;
      beat_dws = beat_dws + {{(BeatDwWidth - 1) {1'b0}}, lane_valid[i]};
    end
  end

  wire bv_bad = in_eop_reg ? ~(bv_granular & bv_contiguous) : ~&in_bv_reg;

  // Current TLP: the new one on a start beat, else the open one
  wire cur_hdr4 = beat_start ? hdr4 : ctx_hdr4_reg;
  wire cur_with_data = beat_start ? with_data : ctx_with_data_reg;
  wire cur_cpl = beat_start ? new_cpl : ctx_cpl_reg;
  wire cur_entry = beat_start ? new_entry : ctx_entry_reg;
  wire cur_posted = beat_start ? new_posted : ctx_posted_reg;
  wire [`IPN_PQ_ROW_W-1:0] cur_row = beat_start ? alloc_row : ctx_row_reg;
  wire [`IPN_MAX_ROWS_W-1:0] cur_rows = beat_start ? new_rows : ctx_rows_reg;
  wire [IdWidth-1:0] cur_id = beat_start ? id_reg : ctx_id_reg;
  wire [CountWidth-1:0] cur_expected = beat_start ? new_expected : ctx_expected_reg;
  wire [CountWidth-1:0] prior_count = beat_start ? {CountWidth{1'b0}} : ctx_count_reg;
  wire [CountWidth:0] count_sum = {1'b0, prior_count} +
      (in_eop_reg ? {{(CountWidth + 1 - BeatDwWidth) {1'b0}}, beat_dws} : BeatDws);
  wire [CountWidth-1:0] cur_count;
  wire cur_poison = (beat_start ? header_ep : ctx_poison_reg) | in_poison_reg;
  wire cur_malformed = (beat_start ? new_malformed : ctx_malformed_reg) | bv_bad |
      (in_eop_reg & (cur_count != cur_expected));

  // The count saturates, because a broken controller may send beats without end
  assign cur_count = count_sum[CountWidth] ? {CountWidth{1'b1}} : count_sum[CountWidth-1:0];

  // Payload rows
  wire [CarryWidth-1:0] beat_carry = cur_hdr4 ? {32'd0, in_data_reg[`IPN_DATA_W-1:128]} :
      in_data_reg[`IPN_DATA_W-1:96];
  wire [`IPN_DATA_W-1:0] full_row = ctx_hdr4_reg ?
      {in_data_reg[127:0], ctx_carry_reg[CarryWidth-33:0]} : {in_data_reg[95:0], ctx_carry_reg};
  wire [`IPN_DATA_W-1:0] tail_row = {{(`IPN_DATA_W - CarryWidth) {1'b0}}, beat_carry};
  wire index_at_limit = (ctx_index_reg == IndexLimit[IndexWidth-1:0]);
  wire [IndexWidth-1:0] next_index = index_at_limit ? ctx_index_reg : ctx_index_reg + 1'b1;
  wire [IndexWidth-1:0] tail_index = beat_start ? {IndexWidth{1'b0}} : next_index;

  // Row A closes the row held in the carry, row B is the last row of an ending TLP. Every
  // allocated row is written once, even where a short malformed TLP left it without data,
  // because nobody reads the rows of a malformed TLP.
  // The rows of a posted TLP without an entry take their write slots too, with the write
  // itself suppressed. Its record then leaves on the same cycle as with room, so that a
  // one-way sender's register writes and error reports never move with the receiver's
  // credits.
  wire row_a_valid = (truncate | beat_cont) & ctx_posted_reg & (ctx_index_reg < ctx_rows_reg);
  wire [`IPN_PQ_ROW_W-1:0] row_a_row = ctx_row_reg + {{IndexPad{1'b0}}, ctx_index_reg};
  wire [`IPN_DATA_W-1:0] row_a_data = full_row;
  wire [IdWidth-1:0] row_a_id = ctx_id_reg;
  wire row_b_valid = beat_end & cur_posted & (tail_index < cur_rows);
  wire [`IPN_PQ_ROW_W-1:0] row_b_row = cur_row + {{IndexPad{1'b0}}, tail_index};

  // Row write port and spare row
  reg wr_valid_reg;
  reg wr_entry_reg;
  reg [`IPN_PQ_ROW_W-1:0] wr_row_reg;
  reg [`IPN_DATA_W-1:0] wr_data_reg;
  reg spare_valid_reg;
  reg spare_entry_reg;
  reg [`IPN_PQ_ROW_W-1:0] spare_row_reg;
  reg [`IPN_DATA_W-1:0] spare_data_reg;
  reg [IdWidth-1:0] spare_id_reg;
  reg wr_valid_next;
  reg wr_entry_next;
  reg [`IPN_PQ_ROW_W-1:0] wr_row_next;
  reg [`IPN_DATA_W-1:0] wr_data_next;
  reg spare_valid_next;
  reg spare_entry_next;
  reg [`IPN_PQ_ROW_W-1:0] spare_row_next;
  reg [`IPN_DATA_W-1:0] spare_data_next;
  reg [IdWidth-1:0] spare_id_next;

  always @(*) begin
    wr_valid_next    = 1'b1;
    wr_entry_next    = spare_entry_reg;
    wr_row_next      = spare_row_reg;
    wr_data_next     = spare_data_reg;
    spare_valid_next = 1'b0;
    spare_entry_next = spare_entry_reg;
    spare_row_next   = spare_row_reg;
    spare_data_next  = spare_data_reg;
    spare_id_next    = spare_id_reg;
    if (spare_valid_reg) begin
      if (row_a_valid) begin
        spare_valid_next = 1'b1;
        spare_entry_next = ctx_entry_reg;
        spare_row_next   = row_a_row;
        spare_data_next  = row_a_data;
        spare_id_next    = row_a_id;
      end else if (row_b_valid) begin
        spare_valid_next = 1'b1;
        spare_entry_next = cur_entry;
        spare_row_next   = row_b_row;
        spare_data_next  = tail_row;
        spare_id_next    = cur_id;
      end
    end else if (row_a_valid) begin
      wr_entry_next = ctx_entry_reg;
      wr_row_next   = row_a_row;
      wr_data_next  = row_a_data;
      if (row_b_valid) begin
        spare_valid_next = 1'b1;
        spare_entry_next = cur_entry;
        spare_row_next   = row_b_row;
        spare_data_next  = tail_row;
        spare_id_next    = cur_id;
      end
    end else begin
      wr_valid_next = row_b_valid;
      wr_entry_next = cur_entry;
      wr_row_next   = row_b_row;
      wr_data_next  = tail_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg    <= 1'b0;
      spare_valid_reg <= 1'b0;
      wr_entry_reg    <= 1'b0;
      spare_entry_reg <= 1'b0;
    end else begin
      wr_valid_reg    <= wr_valid_next;
      spare_valid_reg <= spare_valid_next;
      wr_entry_reg    <= wr_entry_next;
      spare_entry_reg <= spare_entry_next;
    end
  end

  always @(posedge clk) begin
    wr_row_reg     <= wr_row_next;
    wr_data_reg    <= wr_data_next;
    spare_row_reg  <= spare_row_next;
    spare_data_reg <= spare_data_next;
    spare_id_reg   <= spare_id_next;
  end

  assign pay_wr_valid = wr_valid_reg & wr_entry_reg & rst_n;
  assign pay_wr_row   = wr_row_reg;
  assign pay_wr_data  = wr_data_reg;

  // Context update
  wire [`IPN_HDR_W-1:0] new_header = {hdr4 ? dw3 : 32'd0, dw2, dw1, dw0};

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_open_reg <= 1'b0;
      ctx_hdr4_reg <= 1'b0;
      id_reg       <= {IdWidth{1'b0}};
    end else begin
      if (beat_start) begin
        ctx_open_reg <= ~in_eop_reg;
        ctx_hdr4_reg <= hdr4;
        id_reg       <= id_reg + 1'b1;
      end else if (beat_end) begin
        ctx_open_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_start) begin
      ctx_cpl_reg         <= new_cpl;
      ctx_posted_reg      <= new_posted;
      ctx_kind_reg        <= new_kind;
      ctx_with_data_reg   <= with_data;
      ctx_header_reg      <= new_header;
      ctx_bar_hit_reg     <= in_bar_hit_reg;
      ctx_immediate_reg   <= new_immediate;
      ctx_expected_reg    <= new_expected;
      ctx_entry_reg       <= new_entry;
      ctx_sender_full_reg <= new_sender_full;
      ctx_sender_reg      <= new_sender;
      ctx_np_overflow_reg <= new_np_overflow;
      ctx_seq_reg         <= alloc_seq;
      ctx_row_reg         <= alloc_row;
      ctx_rows_reg        <= new_rows;
      ctx_credits_reg     <= new_credits;
      ctx_stamp_reg       <= posted_arrival_count;
      ctx_id_reg          <= id_reg;
    end
    if (beat_start | beat_cont) begin
      ctx_count_reg     <= cur_count;
      ctx_malformed_reg <= cur_malformed;
      ctx_poison_reg    <= cur_poison;
      ctx_index_reg     <= tail_index;
      ctx_carry_reg     <= beat_carry;
    end
  end

  // Records of the truncated TLP and of the TLP ending on this beat
  wire [RecWidth-1:0] old_record = {
    ctx_sender_reg,
    ctx_np_overflow_reg,
    ctx_sender_full_reg,
    ctx_posted_reg,
    ctx_kind_reg,
    ctx_header_reg,
    ctx_bar_hit_reg,
    ctx_immediate_reg,
    ctx_poison_reg & ctx_with_data_reg,
    1'b1,
    ctx_entry_reg,
    ctx_seq_reg,
    ctx_row_reg,
    ctx_credits_reg,
    ctx_stamp_reg,
    ctx_id_reg
  };
  wire [RecWidth-1:0] cur_record = beat_start ? {
    new_sender,
    new_np_overflow,
    new_sender_full,
    new_posted,
    new_kind,
    new_header,
    in_bar_hit_reg,
    new_immediate,
    cur_poison & with_data,
    cur_malformed,
    new_entry,
    alloc_seq,
    alloc_row,
    new_credits,
    posted_arrival_count,
    id_reg
  } : {
    ctx_sender_reg,
    ctx_np_overflow_reg,
    ctx_sender_full_reg,
    ctx_posted_reg,
    ctx_kind_reg,
    ctx_header_reg,
    ctx_bar_hit_reg,
    ctx_immediate_reg,
    cur_poison & ctx_with_data_reg,
    cur_malformed,
    ctx_entry_reg,
    ctx_seq_reg,
    ctx_row_reg,
    ctx_credits_reg,
    ctx_stamp_reg,
    ctx_id_reg
  };
  wire [CplRecWidth-1:0] old_cpl_record = {
    ctx_header_reg[95:0], ctx_stamp_reg, ctx_poison_reg & ctx_with_data_reg, 1'b1
  };
  wire [CplRecWidth-1:0] cur_cpl_record = {
    beat_start ? new_header[95:0] : ctx_header_reg[95:0],
    beat_start ? posted_arrival_count : ctx_stamp_reg,
    cur_poison & cur_with_data,
    cur_malformed
  };

  wire old_req_push = truncate & ~ctx_cpl_reg;
  wire old_cpl_push = truncate & ctx_cpl_reg;
  wire cur_req_push = beat_end & ~cur_cpl;
  wire cur_cpl_push = beat_end & cur_cpl;

  // Record FIFOs
  wire req_pop;
  wire [RecWidth-1:0] req_head;
  wire cpl_pop;
  wire [CplRecWidth-1:0] cpl_head;

  // A posted record leaves only once its last row has been handed to the RAM
  wire req_rows_done = ~(spare_valid_reg & (spare_id_reg == req_head[RecId+:IdWidth]));

  ipn_rx_records #(
      .REC_WIDTH    (RecWidth),
      .CPL_REC_WIDTH(CplRecWidth)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .old_req_push  (old_req_push),
      .old_record    (old_record),
      .cur_req_push  (cur_req_push),
      .cur_record    (cur_record),
      .req_rows_done (req_rows_done),
      .req_pop       (req_pop),
      .req_head      (req_head),
      .old_cpl_push  (old_cpl_push),
      .old_cpl_record(old_cpl_record),
      .cur_cpl_push  (cur_cpl_push),
      .cur_cpl_record(cur_cpl_record),
      .cpl_pop       (cpl_pop),
      .cpl_head      (cpl_head)
  );

  // Request record fields
  assign req_valid = req_pop;
  assign req_posted = req_head[RecPosted];
  assign req_kind = req_head[RecKind+:`IPN_KIND_W];
  assign req_header = req_head[RecHeader+:`IPN_HDR_W];
  assign req_bar_hit = req_head[RecBarHit+:`IPN_BAR_HIT_W];
  assign req_immediate = req_head[RecImmediate+:64];
  assign req_poisoned = req_head[RecPoisoned];
  assign req_malformed = req_head[RecMalformed];
  assign req_has_entry = req_head[RecEntry];
  assign req_sender_full = req_head[RecSenderFull];
  assign req_np_overflow = req_head[RecNpOverflow];
  assign req_sender = req_head[RecSender];
  assign req_seq = req_head[RecSeq+:`IPN_SEQ_W];
  assign req_row = req_head[RecRow+:`IPN_PQ_ROW_W];
  assign req_data_credits = req_head[RecCredits+:`IPN_TLP_DATA_CRED_W];
  assign req_stamp = req_head[RecStamp+:`IPN_SEQ_W];

  // Header fields of the record
  assign req_addr = req_header[29] ? {req_header[95:64], req_header[127:98], 2'b00} :
      {{(`IPN_ADDR_W - 32) {1'b0}}, req_header[95:66], 2'b00};
  assign req_length = req_header[9:0];
  assign req_first_be = req_header[35:32];
  assign req_last_be = req_header[39:36];
  assign req_requester_id = req_header[63:48];
  assign req_tag = {req_header[23], req_header[19], req_header[47:40]};
  assign req_tc = req_header[22:20];
  assign req_attr = {req_header[18], req_header[13:12]};
  assign req_at = req_header[11:10];

  // Completion records
  assign cpl_valid = cpl_pop;
  assign cpl_header = {{(`IPN_HDR_W - 96) {1'b0}}, cpl_head[CplRecHeader+:96]};
  assign cpl_poisoned = cpl_head[CplRecPoisoned];
  assign cpl_malformed = cpl_head[CplRecMalformed];
  assign cpl_stamp = cpl_head[CplRecStamp+:`IPN_SEQ_W];

  // Completion beats leave straight from the input register
  assign cpl_beat_valid = (beat_start & new_cpl) | (beat_cont & ctx_cpl_reg);
  assign cpl_beat_sop = in_sop_reg;
  assign cpl_beat_eop = in_eop_reg;
  assign cpl_beat_data = in_data_reg;
  assign cpl_beat_byte_valid = in_bv_reg;

endmodule
