// Egress TLP builder of one port.
// Commands from the arbiter wait in two slots. Payload rows are fetched in slot order,
// posted rows from the posted queue and completion rows from the completion buffer, each
// into its own four-row FIFO, so a reset flush of the posted queue never touches
// completion data. The beat engine works on the older slot, rotating two neighbouring
// rows by DWs so the payload lands right behind the header, and beats leave through one
// output register, so a TLP, once started, runs at full rate.

`include "ipn_defs.vh"

module ipn_tx_builder (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Arbiter
    input  wire                                    cmd_valid,
    output wire                                    cmd_ready,
    input  wire                                    cmd_posted,
    input  wire [                  `IPN_HDR_W-1:0] cmd_header,
    input  wire                                    cmd_header_4dw,
    input  wire [             `IPN_RCPL_LEN_W-1:0] cmd_length,
    input  wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw,
    input  wire [                            63:0] cmd_data,
    input  wire                                    cmd_last_piece,
    input  wire [       `IPN_RCPL_DATA_CRED_W-1:0] cmd_data_credits,
    input  wire                                    cmd_return,
    input  wire                                    cmd_poison,
    input  wire [             `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row,
    input  wire [              `IPN_DW_LANE_W-1:0] cmd_cbuf_dw,
    input  wire                                    discard_req,
    output wire                                    idle,
    output wire                                    posted_idle,
    output wire                                    refund_valid,
    output wire [                             1:0] refund_ph,
    output wire [         `IPN_RCPL_DATA_CRED_W:0] refund_pd,

    // Posted queue
    output wire                     pay_rd_en,
    output wire [`IPN_PQ_ROW_W-1:0] pay_rd_row,
    input  wire [  `IPN_DATA_W-1:0] pay_rd_data,
    output wire                     head_retire,
    output wire                     head_discard,
    output wire                     head_started,
    output wire                     bme_discard,

    // Completion buffer of the returned completions
    output wire                       cbuf_rd_en,
    output wire [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row,
    input  wire [    `IPN_DATA_W-1:0] cbuf_rd_data,
    output wire                       rcpl_sent,

    // TX stream
    output wire [`IPN_DATA_W-1:0] m_tx_data,
    output wire                   m_tx_valid,
    input  wire                   m_tx_ready,
    output wire                   m_tx_sop,
    output wire                   m_tx_eop,
    output wire [  `IPN_BV_W-1:0] m_tx_byte_valid,
    output wire                   m_tx_poison
);

  localparam integer Lanes = `IPN_DW_PER_BEAT;
  localparam integer RowFifo = 4;
  localparam integer RowWidth = (`IPN_CBUF_ROW_W > `IPN_PQ_ROW_W) ? `IPN_CBUF_ROW_W : `IPN_PQ_ROW_W;
  localparam integer LengthWidth = `IPN_RCPL_LEN_W;
  localparam integer CreditWidth = `IPN_RCPL_DATA_CRED_W;
  localparam integer LaneWidth = `IPN_DW_LANE_W;
  localparam integer SourceDwWidth = `IPN_PQ_ROW_W + `IPN_DW_LANE_W;
  localparam integer RowPad = `IPN_PQ_ROW_W - 3;

  // Static part of a slot, packed
  localparam integer FieldPosted = 0;
  localparam integer Field4dw = 1;
  localparam integer FieldLast = 2;
  localparam integer FieldReturn = 3;
  localparam integer FieldCbuf = 4;
  localparam integer FieldPoison = 5;
  localparam integer FieldLength = 6;
  localparam integer FieldFirstRow = FieldLength + LengthWidth;
  localparam integer FieldRows = FieldFirstRow + RowWidth;
  localparam integer FieldShift = FieldRows + 3;
  localparam integer FieldCredits = FieldShift + LaneWidth;
  localparam integer FieldData = FieldCredits + CreditWidth;
  localparam integer FieldHeader = FieldData + 64;
  localparam integer SlotWidth = FieldHeader + `IPN_HDR_W;

  // New command
  // Only the row part of the span counts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LengthWidth-1:0] cmd_span;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   cmd_cbuf;
  wire [  LaneWidth-1:0] cmd_shift;
  wire [   RowWidth-1:0] cmd_first_row;
  wire [            2:0] cmd_rows;
  wire [  SlotWidth-1:0] cmd_slot;
  wire                   cmd_fire;

  assign cmd_cbuf = cmd_return && (cmd_length != {LengthWidth{1'b0}});
  assign cmd_shift = cmd_cbuf ? cmd_cbuf_dw : cmd_src_dw[LaneWidth-1:0];
  assign cmd_first_row = cmd_cbuf ? cmd_cbuf_row :
      {{(RowWidth - `IPN_PQ_ROW_W) {1'b0}}, cmd_src_dw[SourceDwWidth-1:LaneWidth]};
  assign cmd_span = {{(LengthWidth - LaneWidth) {1'b0}}, cmd_shift} + cmd_length - 1'b1;
  assign cmd_rows = (cmd_posted || cmd_cbuf) ? (cmd_span[LengthWidth-1:LaneWidth] + 3'd1) : 3'd0;
  assign cmd_slot = {
    cmd_header,
    cmd_data,
    cmd_data_credits,
    cmd_shift,
    cmd_rows,
    cmd_first_row,
    cmd_length,
    cmd_poison,
    cmd_cbuf,
    cmd_return,
    cmd_last_piece,
    cmd_header_4dw,
    cmd_posted
  };

  // Slots: 0 is the one being sent, 1 the next
  reg [SlotWidth-1:0] slot0_reg;
  reg                 slot0_valid_reg;
  reg [          2:0] slot0_fetched_reg;
  reg                 slot0_started_reg;
  reg                 slot0_poison_reg;
  reg                 slot0_retired_reg;
  reg                 slot0_sent_reg;
  reg [SlotWidth-1:0] slot1_reg;
  reg                 slot1_valid_reg;
  reg [          2:0] slot1_fetched_reg;

  assign cmd_ready = !slot1_valid_reg;
  assign cmd_fire  = cmd_valid && cmd_ready;

  wire                   s0_posted;
  wire                   s0_4dw;
  wire                   s0_last;
  wire                   s0_return;
  wire                   s0_cbuf;
  wire                   s0_send_poisoned;
  wire [LengthWidth-1:0] s0_length;
  wire [   RowWidth-1:0] s0_first_row;
  wire [            2:0] s0_rows;
  wire [  LaneWidth-1:0] s0_shift;
  wire [CreditWidth-1:0] s0_credits;
  wire [           63:0] s0_data;
  wire [ `IPN_HDR_W-1:0] s0_header;
  wire                   s1_posted;
  wire                   s1_cbuf;
  wire [   RowWidth-1:0] s1_first_row;
  wire [            2:0] s1_rows;
  wire [CreditWidth-1:0] s1_credits;

  assign s0_posted        = slot0_reg[FieldPosted];
  assign s0_4dw           = slot0_reg[Field4dw];
  assign s0_last          = slot0_reg[FieldLast];
  assign s0_return        = slot0_reg[FieldReturn];
  assign s0_cbuf          = slot0_reg[FieldCbuf];
  assign s0_send_poisoned = slot0_reg[FieldPoison];
  assign s0_length        = slot0_reg[FieldLength+:LengthWidth];
  assign s0_first_row     = slot0_reg[FieldFirstRow+:RowWidth];
  assign s0_rows          = slot0_reg[FieldRows+:3];
  assign s0_shift         = slot0_reg[FieldShift+:LaneWidth];
  assign s0_credits       = slot0_reg[FieldCredits+:CreditWidth];
  assign s0_data          = slot0_reg[FieldData+:64];
  assign s0_header        = slot0_reg[FieldHeader+:`IPN_HDR_W];
  assign s1_posted        = slot1_reg[FieldPosted];
  assign s1_cbuf          = slot1_reg[FieldCbuf];
  assign s1_first_row     = slot1_reg[FieldFirstRow+:RowWidth];
  assign s1_rows          = slot1_reg[FieldRows+:3];
  assign s1_credits       = slot1_reg[FieldCredits+:CreditWidth];

  // Idle for the posted queue: no piece of a write is held, so the arbiter may discard
  // the head. Completions in the slots do not count, or a stream of them could hold it.
  assign idle             = !(slot0_valid_reg && s0_posted) && !(slot1_valid_reg && s1_posted);

  // Posted row fetch
  reg  [            2:0] row_count_reg;
  reg  [            1:0] row_wr_ptr_reg;
  reg  [            1:0] row_rd_ptr_reg;
  reg                    row_inflight_reg;
  reg  [`IPN_DATA_W-1:0] row_fifo_reg     [0:RowFifo-1];
  wire                   fetch0;
  wire                   fetch1;
  wire                   fetch_room;
  wire                   read_fire;
  wire                   read_slot0;
  wire                   read_slot1;
  wire                   fetch_cmd;
  wire                   read_cmd;
  wire                   row_push;
  wire                   row_pop;
  wire [`IPN_DATA_W-1:0] row_head;

  assign fetch0 = slot0_valid_reg && s0_posted && !slot0_poison_reg &&
      (slot0_fetched_reg != s0_rows);
  assign fetch1 = slot1_valid_reg && s1_posted && (slot1_fetched_reg != s1_rows);
  assign fetch_room = ({1'b0, row_count_reg} + {3'd0, row_inflight_reg}) < RowFifo[3:0];

  // A new posted command reads its first row in the cycle it is accepted, when every
  // older row has been read. This keeps back-to-back 256-byte writes at five cycles each.
  assign fetch_cmd = cmd_fire && cmd_posted && !fetch0 && !fetch1;
  assign read_fire = (fetch0 || fetch1 || fetch_cmd) && fetch_room && !flush;
  assign read_slot0 = read_fire && fetch0;
  assign read_slot1 = read_fire && !fetch0 && fetch1;
  assign read_cmd = read_fire && !fetch0 && !fetch1;

  assign pay_rd_en = read_fire;
  assign pay_rd_row = fetch0 ?
      (s0_first_row[`IPN_PQ_ROW_W-1:0] + {{RowPad{1'b0}}, slot0_fetched_reg}) :
      fetch1 ? (s1_first_row[`IPN_PQ_ROW_W-1:0] + {{RowPad{1'b0}}, slot1_fetched_reg}) :
      cmd_src_dw[SourceDwWidth-1:LaneWidth];

  assign row_push = row_inflight_reg && !flush;
  assign row_head = row_fifo_reg[row_rd_ptr_reg];

  // Completion row fetch, in the same order and never flushed
  reg  [                2:0] cbuf_count_reg;
  reg  [                1:0] cbuf_wr_ptr_reg;
  reg  [                1:0] cbuf_rd_ptr_reg;
  reg                        cbuf_inflight_reg;
  reg  [    `IPN_DATA_W-1:0] cbuf_fifo_reg     [0:RowFifo-1];
  wire                       cbuf_fetch0;
  wire                       cbuf_fetch1;
  wire                       cbuf_fetch_cmd;
  wire                       cbuf_read_fire;
  wire                       cbuf_read_slot0;
  wire                       cbuf_read_slot1;
  wire                       cbuf_read_cmd;
  wire                       cbuf_pop;
  wire                       cbuf_ready;
  wire [    `IPN_DATA_W-1:0] cbuf_head;
  wire [`IPN_CBUF_ROW_W-1:0] cbuf_row0;
  wire [`IPN_CBUF_ROW_W-1:0] cbuf_row1;

  assign cbuf_fetch0 = slot0_valid_reg && s0_cbuf && (slot0_fetched_reg != s0_rows);
  assign cbuf_fetch1 = slot1_valid_reg && s1_cbuf && (slot1_fetched_reg != s1_rows);
  assign cbuf_fetch_cmd = cmd_fire && cmd_cbuf && !cbuf_fetch0 && !cbuf_fetch1;
  assign cbuf_read_fire = (cbuf_fetch0 || cbuf_fetch1 || cbuf_fetch_cmd) &&
      (({1'b0, cbuf_count_reg} + {3'd0, cbuf_inflight_reg}) < RowFifo[3:0]);
  assign cbuf_read_slot0 = cbuf_read_fire && cbuf_fetch0;
  assign cbuf_read_slot1 = cbuf_read_fire && !cbuf_fetch0 && cbuf_fetch1;
  assign cbuf_read_cmd = cbuf_read_fire && !cbuf_fetch0 && !cbuf_fetch1;

  // Rows wrap at the end of the buffer
  assign cbuf_row0 = s0_first_row[`IPN_CBUF_ROW_W-1:0] +
      {{(`IPN_CBUF_ROW_W - 3) {1'b0}}, slot0_fetched_reg};
  assign cbuf_row1 = s1_first_row[`IPN_CBUF_ROW_W-1:0] +
      {{(`IPN_CBUF_ROW_W - 3) {1'b0}}, slot1_fetched_reg};
  assign cbuf_rd_en = cbuf_read_fire;
  assign cbuf_rd_row = cbuf_fetch0 ? cbuf_row0 : cbuf_fetch1 ? cbuf_row1 : cmd_cbuf_row;

  // An empty FIFO passes the row arriving from the buffer straight on, so a completion
  // whose row was read in its acceptance cycle starts one cycle later.
  assign cbuf_ready = (cbuf_count_reg != 3'd0) || cbuf_inflight_reg;
  assign cbuf_head = (cbuf_count_reg == 3'd0) ? cbuf_rd_data : cbuf_fifo_reg[cbuf_rd_ptr_reg];

  // Beat engine
  reg  [            2:0] beat_reg;
  reg                    preloaded_reg;
  reg  [`IPN_DATA_W-1:0] prev_row_reg;
  wire                   s0_fetch;
  wire                   single_row;
  wire [            2:0] header_dws;
  wire [LengthWidth-1:0] total_dws;
  wire [            2:0] beats;
  wire [LengthWidth-1:0] beat_left;
  wire                   preload_needed;
  wire [  LaneWidth-1:0] rotate;
  wire [            3:0] pop_index;
  wire                   need_pop;
  wire                   row_ready;
  wire                   out_free;
  wire                   blocked_by_flush;
  wire                   preload_step;
  wire                   beat_ready;
  wire                   beat_step;
  wire                   sop_step;
  wire                   done0;
  wire                   drop0;
  wire                   drop1;
  wire                   pop_step;

  assign s0_fetch = s0_posted || s0_cbuf;
  assign header_dws = s0_4dw ? 3'd4 : 3'd3;
  assign total_dws = {{(LengthWidth - 3) {1'b0}}, header_dws} + s0_length;
  assign beats = total_dws[LengthWidth-1:LaneWidth] + {2'd0, total_dws[LaneWidth-1:0] != 0};
  assign beat_left = total_dws - {beat_reg, {LaneWidth{1'b0}}};
  // A completion whose data lies in one row from lane 3 on is a single beat. It takes that
  // row as both halves of the pair, so it needs no preload cycle.
  assign single_row = s0_cbuf && (s0_rows == 3'd1) && (s0_shift >= {1'b0, header_dws});
  assign preload_needed = s0_fetch && !slot0_poison_reg && !single_row &&
      (s0_shift >= {1'b0, header_dws});
  assign rotate = s0_shift - {1'b0, header_dws};
  assign pop_index = {1'b0, beat_reg} + {3'd0, preload_needed};
  assign need_pop = s0_fetch && !slot0_poison_reg && (pop_index < {1'b0, s0_rows});
  assign row_ready = s0_cbuf ? cbuf_ready : (row_count_reg != 3'd0);
  assign out_free = !m_tx_valid || m_tx_ready;

  // A posted TLP that has not started by the flush is dropped, so its start beat is held
  assign blocked_by_flush = flush && s0_posted && !slot0_started_reg;

  assign preload_step = slot0_valid_reg && preload_needed && !preloaded_reg && row_ready &&
      !blocked_by_flush;
  assign beat_ready = slot0_valid_reg && (preloaded_reg || !preload_needed) &&
      (!need_pop || row_ready) && !blocked_by_flush;
  assign beat_step = beat_ready && out_free;
  assign sop_step = beat_step && (beat_reg == 3'd0);
  assign done0 = beat_step && (beat_reg == beats - 3'd1);
  assign drop0 = flush && slot0_valid_reg && s0_posted && !slot0_started_reg;
  assign drop1 = flush && slot1_valid_reg && s1_posted;
  assign pop_step = preload_step || (beat_step && need_pop);
  assign row_pop = pop_step && !s0_cbuf;
  assign cbuf_pop = pop_step && s0_cbuf;

  // Beat data: header first, then the rotated rows or the data carried in the command
  wire [   `IPN_DATA_W-1:0] fifo_head;
  wire [2*`IPN_DATA_W-33:0] row_pair;
  wire [   `IPN_DATA_W-1:0] rotated;
  wire [   `IPN_DATA_W-1:0] carried;
  wire [   `IPN_DATA_W-1:0] payload;
  wire [   `IPN_DATA_W-1:0] beat_data;
  wire [     `IPN_BV_W-1:0] beat_byte_valid;

  // Lane 15 of the newer row never lands in a beat, since the rotation is at most 15 DWs
  assign fifo_head = s0_cbuf ? cbuf_head : row_head;
  assign row_pair = {fifo_head[`IPN_DATA_W-33:0], single_row ? fifo_head : prev_row_reg};
  assign rotated = row_pair[32*rotate+:`IPN_DATA_W];
  assign carried = s0_4dw ? {{(`IPN_DATA_W - 192) {1'b0}}, s0_data, 128'd0} :
      {{(`IPN_DATA_W - 160) {1'b0}}, s0_data, 96'd0};
  assign payload = s0_fetch ? rotated : carried;

  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      wire in_header;
      wire in_tlp;

      if (lane < 4) begin : g_header
        assign in_header = (beat_reg == 3'd0) && (lane < header_dws);
      end else begin : g_payload
        assign in_header = 1'b0;
      end
      assign in_tlp = beat_left > lane;
      assign beat_data[32*lane+:32] = in_header ? s0_header[32*(lane%4)+:32] :
          in_tlp ? payload[32*lane+:32] : 32'd0;
      assign beat_byte_valid[4*lane+:4] = in_tlp ? 4'hF : 4'h0;
    end
  endgenerate

  // Retirement: the last piece retires once it has started and all its rows are read,
  // so its rows are never reused while we still read them. TX ready is the latest input
  // of the retirement, so it enters the last gates here rather than through the wide
  // fanout of beat_step.
  wire retire_piece;
  wire retire_ready;
  wire start_ready;
  wire started_all;
  wire fetched_all;

  assign started_all = slot0_started_reg || sop_step;
  assign fetched_all = (slot0_fetched_reg == s0_rows) ||
      (read_slot0 && (slot0_fetched_reg + 3'd1 == s0_rows));
  assign retire_ready = slot0_valid_reg && s0_posted && s0_last && !slot0_retired_reg &&
      !slot0_poison_reg && !flush && fetched_all;
  assign start_ready = beat_ready && (beat_reg == 3'd0);
  assign retire_piece = retire_ready && (slot0_started_reg || (start_ready && out_free));

  assign head_retire = retire_piece || discard_req;
  assign head_discard = discard_req;
  assign bme_discard = discard_req;

  // Started pieces of the head write
  // A reset counts the head write as discarded until it has started, and a piece has started
  // once its start beat is on offer. For an egress reset that is the first piece, for a flush
  // the last one, because a flush finishes the piece being sent and drops the rest. The last
  // piece may start before its rows are all read, so a write can be fully started and still
  // queued.
  reg  head_first_started_reg;
  reg  head_last_started_reg;
  wire posted_start;

  assign posted_start = sop_step && s0_posted;

  always @(posedge clk) begin
    if (!rst_n || flush || head_retire) begin
      head_first_started_reg <= 1'b0;
      head_last_started_reg  <= 1'b0;
    end else if (posted_start) begin
      head_first_started_reg <= 1'b1;
      head_last_started_reg  <= s0_last;
    end
  end

  assign head_started = flush ? head_last_started_reg : head_first_started_reg;

  // A returned completion is reported once its last row read has come back, so the
  // read path may free the rows from the cycle of the pulse.
  reg  rcpl_sent_reg;
  wire sent_now;

  assign sent_now = slot0_valid_reg && s0_return && !slot0_sent_reg &&
      (slot0_fetched_reg == s0_rows);
  assign rcpl_sent = rcpl_sent_reg;

  // Credits of dropped pieces go back to the arbiter
  assign refund_valid = drop0 || drop1;
  assign refund_ph = {1'b0, drop0} + {1'b0, drop1};
  assign refund_pd = (drop0 ? {1'b0, s0_credits} : {(CreditWidth + 1) {1'b0}}) +
      (drop1 ? {1'b0, s1_credits} : {(CreditWidth + 1) {1'b0}});

  // Slot movement
  wire       keep0;
  wire       keep1;
  wire [2:0] read0;
  wire [2:0] read1;
  wire [2:0] read_new;

  assign keep0 = slot0_valid_reg && !done0 && !drop0;
  assign keep1 = slot1_valid_reg && !drop1;
  assign read0 = {2'd0, read_slot0 || cbuf_read_slot0};
  assign read1 = {2'd0, read_slot1 || cbuf_read_slot1};
  assign read_new = {2'd0, read_cmd || cbuf_read_cmd};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot0_valid_reg   <= 1'b0;
      slot0_fetched_reg <= 0;
      slot0_started_reg <= 1'b0;
      slot0_poison_reg  <= 1'b0;
      slot0_retired_reg <= 1'b0;
      slot0_sent_reg    <= 1'b0;
      slot1_valid_reg   <= 1'b0;
      slot1_fetched_reg <= 0;
      beat_reg          <= 0;
      preloaded_reg     <= 1'b0;
    end else if (keep0) begin
      slot0_fetched_reg <= slot0_fetched_reg + read0;
      slot0_started_reg <= started_all;
      slot0_retired_reg <= slot0_retired_reg || retire_piece;
      slot0_sent_reg    <= slot0_sent_reg || sent_now;
      if (flush && s0_posted) begin
        slot0_poison_reg <= 1'b1;
      end
      beat_reg      <= beat_reg + {2'd0, beat_step};
      preloaded_reg <= preloaded_reg || preload_step;
      if (keep1) begin
        slot1_fetched_reg <= slot1_fetched_reg + read1;
      end else begin
        slot1_valid_reg   <= cmd_fire;
        slot1_fetched_reg <= read_new;
      end
    end else begin
      beat_reg          <= 0;
      preloaded_reg     <= 1'b0;
      slot0_started_reg <= 1'b0;
      slot0_poison_reg  <= 1'b0;
      slot0_retired_reg <= 1'b0;
      slot0_sent_reg    <= 1'b0;
      if (keep1) begin
        slot0_valid_reg   <= 1'b1;
        slot0_fetched_reg <= slot1_fetched_reg + read1;
        slot1_valid_reg   <= cmd_fire;
        slot1_fetched_reg <= 0;
      end else begin
        slot0_valid_reg   <= cmd_fire;
        slot0_fetched_reg <= read_new;
        slot1_valid_reg   <= 1'b0;
        slot1_fetched_reg <= 0;
      end
    end
  end

  always @(posedge clk) begin
    if (keep0) begin
      if (!keep1) begin
        slot1_reg <= cmd_slot;
      end
    end else if (keep1) begin
      slot0_reg <= slot1_reg;
      slot1_reg <= cmd_slot;
    end else begin
      slot0_reg <= cmd_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rcpl_sent_reg <= 1'b0;
    end else begin
      rcpl_sent_reg <= sent_now;
    end
  end

  // Posted row FIFO
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      row_count_reg    <= 0;
      row_wr_ptr_reg   <= 0;
      row_rd_ptr_reg   <= 0;
      row_inflight_reg <= 1'b0;
    end else begin
      row_inflight_reg <= read_fire;
      if (row_push) begin
        row_wr_ptr_reg <= row_wr_ptr_reg + 2'd1;
      end
      if (row_pop) begin
        row_rd_ptr_reg <= row_rd_ptr_reg + 2'd1;
      end
      row_count_reg <= row_count_reg + {2'd0, row_push} - {2'd0, row_pop};
    end
  end

  always @(posedge clk) begin
    if (row_push) begin
      row_fifo_reg[row_wr_ptr_reg] <= pay_rd_data;
    end
  end

  // Completion row FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      cbuf_count_reg    <= 0;
      cbuf_wr_ptr_reg   <= 0;
      cbuf_rd_ptr_reg   <= 0;
      cbuf_inflight_reg <= 1'b0;
    end else begin
      cbuf_inflight_reg <= cbuf_read_fire;
      if (cbuf_inflight_reg) begin
        cbuf_wr_ptr_reg <= cbuf_wr_ptr_reg + 2'd1;
      end
      if (cbuf_pop) begin
        cbuf_rd_ptr_reg <= cbuf_rd_ptr_reg + 2'd1;
      end
      cbuf_count_reg <= cbuf_count_reg + {2'd0, cbuf_inflight_reg} - {2'd0, cbuf_pop};
    end
  end

  always @(posedge clk) begin
    if (cbuf_inflight_reg) begin
      cbuf_fifo_reg[cbuf_wr_ptr_reg] <= cbuf_rd_data;
    end
    if (pop_step) begin
      prev_row_reg <= fifo_head;
    end
  end

  // Output register
  reg                   out_valid_reg;
  reg [`IPN_DATA_W-1:0] out_data_reg;
  reg                   out_sop_reg;
  reg                   out_eop_reg;
  reg [  `IPN_BV_W-1:0] out_byte_valid_reg;
  reg                   out_poison_reg;
  reg                   out_posted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_sop_reg    <= 1'b0;
      out_eop_reg    <= 1'b0;
      out_poison_reg <= 1'b0;
      out_posted_reg <= 1'b0;
    end else if (beat_step) begin
      out_valid_reg  <= 1'b1;
      out_sop_reg    <= sop_step;
      out_eop_reg    <= done0;
      out_poison_reg <= (s0_posted && (slot0_poison_reg || flush)) || s0_send_poisoned;
      out_posted_reg <= s0_posted;
    end else if (m_tx_ready) begin
      out_valid_reg <= 1'b0;
    end else if (flush && out_posted_reg && out_valid_reg) begin
      // A waiting beat of a write from the flushed queue is sent poisoned
      out_poison_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (beat_step) begin
      out_data_reg       <= beat_data;
      out_byte_valid_reg <= beat_byte_valid;
    end
  end

  // No piece of a write is held and no beat of one waits at the output, so a flush of
  // the posted queue can change nothing on the TX stream
  assign posted_idle     = idle && !(out_valid_reg && out_posted_reg);

  assign m_tx_valid      = out_valid_reg;
  assign m_tx_data       = out_data_reg;
  assign m_tx_sop        = out_sop_reg;
  assign m_tx_eop        = out_eop_reg;
  assign m_tx_byte_valid = out_byte_valid_reg;
  assign m_tx_poison     = out_poison_reg;

endmodule
