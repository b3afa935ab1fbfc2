// Completion intake of one read path, on the completer port Y.
// A start beat looks its tag up in the tracker, reads the piece and checks the header
// against the bytes the piece expects, counting completions still waiting for their
// records as if they had passed. The data goes to the completion buffer at its address
// offset as the beats pass, and the piece state commits when the parser's record says
// the completion was well formed, in completion order.

`include "ipn_defs.vh"

module ipn_cpl_intake (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,

    input wire [   `IPN_BUS_W-1:0] cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cfg_device,

    input wire                   beat_valid,
    input wire                   beat_sop,
    input wire                   beat_eop,
    input wire [`IPN_DATA_W-1:0] beat_data,

    input wire                  rec_valid,
    // Completion headers have three DWs
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`IPN_HDR_W-1:0] rec_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  rec_poisoned,
    input wire                  rec_malformed,
    input wire [`IPN_SEQ_W-1:0] rec_stamp,

    // Tag lookup, answered in the next cycle
    output wire                    lookup_valid,
    output wire [  `IPN_TAG_W-1:0] lookup_tag,
    input  wire                    lookup_hit,
    input  wire [`IPN_PIECE_W-1:0] lookup_piece,

    // Piece read, same cycle
    output wire [     `IPN_PIECE_W-1:0] piece_index,
    input  wire                         piece_waiting,
    input  wire [   `IPN_GRANULE_W-1:0] piece_granule,
    input  wire [`IPN_GRANULE_DW_W-1:0] piece_addr_dw,
    input  wire [                  1:0] piece_first_byte,
    input  wire [         `IPN_LEN_W:0] piece_length,
    input  wire [ `IPN_REQ_BYTES_W-1:0] piece_bytes,
    input  wire [ `IPN_REQ_BYTES_W-1:0] piece_received,

    // Piece state of the completion being placed in the context list
    output wire [`IPN_PIECE_W-1:0] insert_piece,
    input  wire                    insert_waiting,
    input  wire [  `IPN_TAG_W-1:0] insert_tag,

    // Events that change whether a piece is waiting or which tag it holds
    input wire [ `IPN_PIECES-1:0] flush_pieces,
    input wire                    alloc_valid,
    input wire [`IPN_PIECE_W-1:0] alloc_index,
    input wire                    alloc_live,
    input wire [  `IPN_TAG_W-1:0] alloc_tag,

    // Commit toward the tracker
    output wire                         commit_valid,
    output wire                         commit_pass,
    output wire [     `IPN_PIECE_W-1:0] commit_piece,
    output wire [      `IPN_PIECES-1:0] commit_onehot,
    output wire [       `IPN_TAG_W-1:0] commit_tag,
    output wire                         commit_live,
    input  wire                         commit_orphan,
    // Epoch of the piece that holds the completion's tag, zero when none does
    input  wire                         commit_epoch,
    output wire                         commit_data,
    output wire [`IPN_CPL_STATUS_W-1:0] commit_status,
    output wire                         commit_complete,
    output wire [ `IPN_REQ_BYTES_W-1:0] commit_received,
    output wire [       `IPN_SEQ_W-1:0] commit_stamp,
    output wire                         commit_poison,
    output wire [ `IPN_PIECE_ROW_W-1:0] commit_row_lo,
    output wire [ `IPN_PIECE_ROW_W-1:0] commit_row_hi,

    // A piece lost its tag to a timeout or a flush, so its beats stop writing
    input wire                    kill_valid,
    input wire [`IPN_PIECE_W-1:0] kill_piece,

    // Whether the walker's piece has a completion between lookup and commit, which the
    // timeout waits for, and the pieces whose completion has also delivered its record,
    // which a flush must wait for
    input  wire [`IPN_PIECE_W-1:0] walk_piece,
    output wire                    walk_busy,
    output wire [ `IPN_PIECES-1:0] ended_pieces,

    output wire                       even_wr_en,
    output wire [`IPN_CBUF_ROW_W-2:0] even_wr_addr,
    output wire [    `IPN_DATA_W-1:0] even_wr_data,
    output wire                       odd_wr_en,
    output wire [`IPN_CBUF_ROW_W-2:0] odd_wr_addr,
    output wire [    `IPN_DATA_W-1:0] odd_wr_data,

    output wire                       ev_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_reason,
    output wire [     `IPN_HDR_W-1:0] ev_header,
    output wire                       ev_epoch
);

  localparam integer CtxDepth = 8;
  localparam integer CtxW = 3;
  localparam integer RecW = 3;
  localparam integer BytesW = `IPN_REQ_BYTES_W;
  localparam integer CplHeaderW = 3 * 32;
  localparam integer LaneW = `IPN_DW_LANE_W;
  localparam integer RowW = `IPN_PIECE_ROW_W;
  localparam integer RelW = `IPN_LEN_W + 1 - LaneW;

  integer i;

  // Context list: completions from stage 2 until their commit
  reg [CtxDepth-1:0] ctx_valid_reg;
  reg [`IPN_PIECE_W-1:0] ctx_piece_reg[0:CtxDepth-1];
  reg [`IPN_TAG_W-1:0] ctx_tag_reg[0:CtxDepth-1];
  reg [CtxDepth-1:0] ctx_ok_reg;
  reg [CtxDepth-1:0] ctx_live_reg;
  reg [CtxDepth-1:0] ctx_stale_reg;
  reg [CtxDepth-1:0] ctx_chained_reg;
  reg [CtxW-1:0] ctx_base_reg[0:CtxDepth-1];
  reg [CtxDepth-1:0] ctx_closed_reg;
  reg [CtxDepth-1:0] ctx_data_reg;
  reg [CtxDepth-1:0] ctx_final_reg;
  reg [`IPN_CPL_STATUS_W-1:0] ctx_status_reg[0:CtxDepth-1];
  reg [BytesW-1:0] ctx_received_reg[0:CtxDepth-1];
  reg [BytesW-1:0] ctx_next_byte_reg[0:CtxDepth-1];
  reg [BytesW-1:0] ctx_expected_reg[0:CtxDepth-1];
  reg [RowW-1:0] ctx_row_lo_reg[0:CtxDepth-1];
  reg [RowW-1:0] ctx_row_hi_reg[0:CtxDepth-1];
  reg [CtxW-1:0] ctx_head_reg;
  // One-hot copy of the head, for the commit's selects alone
  reg [CtxDepth-1:0] head_onehot_reg;
  // Contexts whose record has arrived, and whether any record waits
  reg [CtxDepth-1:0] ctx_recorded_reg;
  reg rec_waiting_reg;
  reg [CtxW-1:0] ctx_tail_reg;

  // A completion whose record already said malformed will fail, so the next one is checked
  // without it. The records wait in order, so the i-th oldest context owns the i-th record.
  // The flag is kept per context and registered, a cycle behind the record FIFO.
  reg [CtxDepth-1:0] known_malformed_reg;

  // Pending completions of the stage-2 piece. The piece compares are made a cycle ahead
  // against the stage-1 piece, with the piece of the context being inserted in that cycle,
  // to keep the pick short.
  reg [CtxDepth-1:0] same_piece_reg;
  reg [CtxDepth-1:0] eligible;
  reg [CtxDepth*BytesW-1:0] ctx_next_bytes;
  reg [CtxDepth*BytesW-1:0] ctx_expected_all;
  wire insert;

  // Commit of the oldest context in this cycle
  wire head_ready;
  wire [CtxW-1:0] head_next = ctx_head_reg + {{(CtxW - 1) {1'b0}}, head_ready};

  always @(*) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      eligible[i] = ctx_valid_reg[i] & ctx_ok_reg[i] & ~ctx_stale_reg[i] & same_piece_reg[i] &
          ~known_malformed_reg[i];
      ctx_next_bytes[i*BytesW+:BytesW] = ctx_next_byte_reg[i];
      ctx_expected_all[i*BytesW+:BytesW] = ctx_expected_reg[i];
    end
  end

  // Stages 1 and 2: tag lookup, header and piece checks, placement
  wire s1_start;
  wire s2_valid;
  wire s2_sop;
  wire s2_eop;
  wire [`IPN_DATA_W-1:0] s2_data;
  wire [`IPN_TAG_W-1:0] s2_tag;
  wire [`IPN_PIECE_W-1:0] s2_piece;
  wire s2_with_data;
  wire [`IPN_CPL_STATUS_W-1:0] s2_status;
  wire s2_ok;
  wire s2_final;
  wire [BytesW-1:0] s2_new_received;
  wire [BytesW-1:0] s2_new_next_byte;
  wire [BytesW-1:0] s2_new_expected;
  wire [RowW-1:0] s2_row_lo;
  wire [RowW-1:0] s2_row_hi;
  wire s2_chained;
  wire [CtxW-1:0] s2_base;
  wire [LaneW-1:0] rotate;
  wire [`IPN_CBUF_ROW_W-1:0] first_row;
  wire first_wraps;
  wire [RelW-1:0] last_rel;

  ipn_cpl_check #(
      .CTX_DEPTH(CtxDepth),
      .CTX_W    (CtxW)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_bus         (cfg_bus),
      .cfg_device      (cfg_device),
      .beat_valid      (beat_valid),
      .beat_sop        (beat_sop),
      .beat_eop        (beat_eop),
      .beat_data       (beat_data),
      .lookup_valid    (lookup_valid),
      .lookup_tag      (lookup_tag),
      .lookup_hit      (lookup_hit),
      .lookup_piece    (lookup_piece),
      .piece_index     (piece_index),
      .piece_waiting   (piece_waiting),
      .piece_granule   (piece_granule),
      .piece_addr_dw   (piece_addr_dw),
      .piece_first_byte(piece_first_byte),
      .piece_length    (piece_length),
      .piece_bytes     (piece_bytes),
      .piece_received  (piece_received),
      .commit_valid    (commit_valid),
      .commit_pass     (commit_pass),
      .commit_piece    (commit_piece),
      .commit_data     (commit_data),
      .commit_complete (commit_complete),
      .commit_received (commit_received),
      .eligible        (eligible),
      .ctx_final       (ctx_final_reg),
      .ctx_next_bytes  (ctx_next_bytes),
      .ctx_expected    (ctx_expected_all),
      .head_next       (head_next),
      .s1_start        (s1_start),
      .s2_valid        (s2_valid),
      .s2_sop          (s2_sop),
      .s2_eop          (s2_eop),
      .s2_data         (s2_data),
      .s2_tag          (s2_tag),
      .s2_piece        (s2_piece),
      .s2_with_data    (s2_with_data),
      .s2_status       (s2_status),
      .s2_ok           (s2_ok),
      .s2_final        (s2_final),
      .s2_new_received (s2_new_received),
      .s2_new_next_byte(s2_new_next_byte),
      .s2_new_expected (s2_new_expected),
      .s2_row_lo       (s2_row_lo),
      .s2_row_hi       (s2_row_hi),
      .s2_chained      (s2_chained),
      .s2_base         (s2_base),
      .rotate          (rotate),
      .first_row       (first_row),
      .first_wraps     (first_wraps),
      .last_rel        (last_rel)
  );

  wire s2_start = s2_valid & s2_sop;

  // While Y is in reset its parser sends no more records, so a completion without its record
  // is dropped here, and the ones whose records arrived still commit. A start beat that was
  // in stage 1 during the reset is judged the same way one cycle later.
  reg [CtxW:0] ctx_count_reg;
  wire [CtxW:0] ctx_count_next;
  reg s2_before_reset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_before_reset_reg <= 1'b0;
    end else begin
      s2_before_reset_reg <= ~port_rst_n;
    end
  end

  wire drop;

  // Commit: the oldest context with its record
  reg [RecW:0] rec_count_reg;
  wire rec_head_malformed;
  wire rec_head_poisoned;
  wire [`IPN_SEQ_W-1:0] rec_head_stamp;
  wire [CplHeaderW-1:0] rec_head_header;
  wire [CtxDepth-1:0] rec_aged_malformed;

  ipn_cpl_records #(
      .DEPTH_W (RecW),
      .HEADER_W(CplHeaderW)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (rec_valid),
      .push_header   (rec_header[CplHeaderW-1:0]),
      .push_poisoned (rec_poisoned),
      .push_malformed(rec_malformed),
      .push_stamp    (rec_stamp),
      .pop           (head_ready),
      .count         (rec_count_reg),
      .head_malformed(rec_head_malformed),
      .head_poisoned (rec_head_poisoned),
      .head_stamp    (rec_head_stamp),
      .head_header   (rec_head_header),
      .aged_malformed(rec_aged_malformed)
  );

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      same_piece_reg[i] <= (insert && ctx_tail_reg == i[CtxW-1:0]) ?
          (s2_piece == lookup_piece) : (ctx_piece_reg[i] == lookup_piece);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      known_malformed_reg[ctx_head_reg+i[CtxW-1:0]] <= rec_aged_malformed[i];
    end
  end

  // Decision flags of the head context
  // The commit enables writes to every piece, so it decides from copies of the head's flags
  // and of the oldest record's malformed bit. Each copy is loaded from the next state of the
  // context that will be the head, which keeps the pointer's select off the commit. The live
  // bit is still picked by the pointer, because its next state reads a flag of the piece.
  reg head_valid_reg;
  reg head_closed_reg;
  reg head_checked_reg;
  reg [CtxDepth-1:0] ctx_valid_next;
  reg [CtxDepth-1:0] ctx_closed_next;
  reg [CtxDepth-1:0] ctx_ok_next;
  reg [CtxDepth-1:0] ctx_stale_kept;
  reg [CtxDepth-1:0] ctx_stale_next;
  wire [CtxDepth-1:0] behind_onehot = {head_onehot_reg[CtxDepth-2:0], head_onehot_reg[CtxDepth-1]};

  assign head_ready = head_valid_reg & rec_waiting_reg & (head_closed_reg | rec_head_malformed);
  wire head_live = |(ctx_live_reg & head_onehot_reg);
  wire pass = head_checked_reg & ~rec_head_malformed & head_live;
  wire commit_fail = head_ready & ~pass;

  // The check of the completion being inserted comes late, so it is selected last
  wire insert_stale = s2_chained & commit_fail & (s2_base == ctx_head_reg);
  wire insert_at_head = insert & (ctx_tail_reg == head_next);
  wire [CtxDepth-1:0] checked_kept = ctx_ok_reg & ~ctx_stale_kept;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_ready ? |(ctx_valid_next & behind_onehot) :
          |(ctx_valid_next & head_onehot_reg);
    end
  end

  always @(posedge clk) begin
    head_closed_reg <= head_ready ? |(ctx_closed_next & behind_onehot) :
        |(ctx_closed_next & head_onehot_reg);
    if (insert_at_head) begin
      head_checked_reg <= s2_ok & ~insert_stale;
    end else begin
      head_checked_reg <= head_ready ? |(checked_kept & behind_onehot) :
          |(checked_kept & head_onehot_reg);
    end
  end

  // Copy of the head context
  // The commit drives the write enables of every piece, so its fields come from registers
  // that always equal the context at ctx_head_reg rather than from a pick by the pointer.
  reg [`IPN_PIECE_W-1:0] head_piece_reg;
  reg [`IPN_PIECES-1:0] head_piece_onehot_reg;
  reg [`IPN_TAG_W-1:0] head_tag_reg;
  reg head_data_reg;
  reg head_final_reg;
  reg [`IPN_CPL_STATUS_W-1:0] head_status_reg;
  reg [BytesW-1:0] head_received_reg;
  reg [RowW-1:0] head_row_lo_reg;
  reg [RowW-1:0] head_row_hi_reg;
  wire [CtxW-1:0] behind = ctx_head_reg + {{(CtxW - 1) {1'b0}}, 1'b1};
  reg [`IPN_PIECE_W-1:0] behind_piece;
  reg [`IPN_TAG_W-1:0] behind_tag;
  reg behind_data;
  reg behind_final;
  reg [`IPN_CPL_STATUS_W-1:0] behind_status;
  reg [BytesW-1:0] behind_received;
  reg [RowW-1:0] behind_row_lo;
  reg [RowW-1:0] behind_row_hi;

  always @(*) begin
    behind_piece    = {`IPN_PIECE_W{1'b0}};
    behind_tag      = {`IPN_TAG_W{1'b0}};
    behind_data     = 1'b0;
    behind_final    = 1'b0;
    behind_status   = {`IPN_CPL_STATUS_W{1'b0}};
    behind_received = {BytesW{1'b0}};
    behind_row_lo   = {RowW{1'b0}};
    behind_row_hi   = {RowW{1'b0}};
    for (i = 0; i < CtxDepth; i = i + 1) begin
      if (behind == i[CtxW-1:0]) begin
        behind_piece    = behind_piece | ctx_piece_reg[i];
        behind_tag      = behind_tag | ctx_tag_reg[i];
        behind_data     = behind_data | ctx_data_reg[i];
        behind_final    = behind_final | ctx_final_reg[i];
        behind_status   = behind_status | ctx_status_reg[i];
        behind_received = behind_received | ctx_received_reg[i];
        behind_row_lo   = behind_row_lo | ctx_row_lo_reg[i];
        behind_row_hi   = behind_row_hi | ctx_row_hi_reg[i];
      end
    end
  end

  // The next copy is formed for both outcomes of head_ready, which picks it last. Without
  // a commit the copy already holds the head, unless the list was empty.
  localparam integer HeadW = `IPN_PIECE_W + `IPN_TAG_W + 2 + `IPN_CPL_STATUS_W + BytesW + 2 * RowW;
  wire [HeadW-1:0] head_word = {
    head_piece_reg,
    head_tag_reg,
    head_data_reg,
    head_final_reg,
    head_status_reg,
    head_received_reg,
    head_row_lo_reg,
    head_row_hi_reg
  };
  wire [HeadW-1:0] inserted_word = {
    s2_piece, s2_tag, s2_with_data, s2_final, s2_status, s2_new_received, s2_row_lo, s2_row_hi
  };
  wire [HeadW-1:0] behind_word = {
    behind_piece,
    behind_tag,
    behind_data,
    behind_final,
    behind_status,
    behind_received,
    behind_row_lo,
    behind_row_hi
  };
  wire [HeadW-1:0] word_after_commit = (insert && (ctx_tail_reg == behind)) ? inserted_word :
      behind_word;
  wire [HeadW-1:0] word_without_commit = (insert && (ctx_tail_reg == ctx_head_reg)) ?
      inserted_word : head_word;
  wire [HeadW-1:0] head_word_next = head_ready ? word_after_commit : word_without_commit;
  wire [`IPN_PIECE_W-1:0] head_piece_next = head_word_next[HeadW-1-:`IPN_PIECE_W];

  always @(posedge clk) begin
    for (i = 0; i < `IPN_PIECES; i = i + 1) begin
      head_piece_onehot_reg[i] <= (head_piece_next == i[`IPN_PIECE_W-1:0]);
    end
  end

  always @(posedge clk) begin
    {head_piece_reg, head_tag_reg, head_data_reg, head_final_reg, head_status_reg,
     head_received_reg, head_row_lo_reg, head_row_hi_reg} <= head_word_next;
  end

  assign commit_valid    = head_ready;
  assign commit_pass     = pass;
  assign commit_piece    = head_piece_reg;
  assign commit_onehot   = head_piece_onehot_reg;
  assign commit_tag      = head_tag_reg;
  assign commit_live     = head_live;
  assign commit_data     = head_data_reg;
  assign commit_status   = head_status_reg;
  assign commit_complete = head_final_reg & head_data_reg;
  assign commit_received = head_received_reg;
  assign commit_stamp    = rec_head_stamp;
  assign commit_poison   = rec_head_poisoned & head_data_reg;
  assign commit_row_lo   = head_row_lo_reg;
  assign commit_row_hi   = head_row_hi_reg;

  wire commit_frees = head_ready & pass & (~head_data_reg | head_final_reg);

  // Record count
  wire [RecW:0] rec_count_next = rec_count_reg + {{RecW{1'b0}}, rec_valid} -
      {{RecW{1'b0}}, head_ready};
  reg [CtxDepth-1:0] recorded_next;
  reg [CtxW-1:0] age_next;

  // The i-th oldest context owns the i-th record
  always @(*) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      age_next = i[CtxW-1:0] - head_next;
      recorded_next[i] = ({1'b0, age_next} < rec_count_next);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_recorded_reg <= {CtxDepth{1'b0}};
      rec_waiting_reg  <= 1'b0;
      rec_count_reg    <= {(RecW + 1) {1'b0}};
    end else begin
      ctx_recorded_reg <= recorded_next;
      rec_waiting_reg  <= (rec_count_next != {(RecW + 1) {1'b0}});
      rec_count_reg    <= rec_count_next;
    end
  end

  // End beat in stage 3
  wire closed_valid;
  wire [CtxW-1:0] closed_ctx;

  // Context list update
  wire insert_room = (port_rst_n & ~s2_before_reset_reg) | (ctx_count_reg < rec_count_reg);
  assign insert = s2_start & insert_room;
  assign drop = ~port_rst_n & (ctx_count_reg > rec_count_reg);
  // The record FIFO is as deep as the list, so both counts have the same width
  assign ctx_count_next = (drop ? rec_count_reg : ctx_count_reg + {{CtxW{1'b0}}, insert}) -
      {{CtxW{1'b0}}, head_ready};

  always @(*) begin
    ctx_valid_next  = ctx_valid_reg;
    ctx_closed_next = ctx_closed_reg;
    ctx_ok_next     = ctx_ok_reg;
    ctx_stale_kept  = ctx_stale_reg;
    for (i = 0; i < CtxDepth; i = i + 1) begin
      // A failed commit takes back the bytes it promised, so its followers fail too
      if (commit_fail && ctx_chained_reg[i] && ctx_base_reg[i] == ctx_head_reg) begin
        ctx_stale_kept[i] = 1'b1;
      end
    end
    ctx_stale_next = ctx_stale_kept;
    if (closed_valid) begin
      ctx_closed_next[closed_ctx] = 1'b1;
    end
    if (insert) begin
      ctx_valid_next[ctx_tail_reg]  = 1'b1;
      ctx_ok_next[ctx_tail_reg]     = s2_ok;
      ctx_stale_next[ctx_tail_reg]  = insert_stale;
      ctx_closed_next[ctx_tail_reg] = 1'b0;
    end
    if (drop) begin
      for (i = 0; i < CtxDepth; i = i + 1) begin
        if (i >= rec_count_reg) ctx_valid_next[ctx_head_reg+i[CtxW-1:0]] = 1'b0;
      end
    end
    if (head_ready) begin
      ctx_valid_next[ctx_head_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg   <= {CtxDepth{1'b0}};
      ctx_head_reg    <= {CtxW{1'b0}};
      head_onehot_reg <= {{(CtxDepth - 1) {1'b0}}, 1'b1};
      ctx_tail_reg    <= {CtxW{1'b0}};
      ctx_count_reg   <= {(CtxW + 1) {1'b0}};
    end else begin
      ctx_valid_reg <= ctx_valid_next;
      if (insert) begin
        ctx_tail_reg <= ctx_tail_reg + {{(CtxW - 1) {1'b0}}, 1'b1};
      end
      if (drop) begin
        ctx_tail_reg <= ctx_head_reg + rec_count_reg[CtxW-1:0];
      end
      if (head_ready) begin
        ctx_head_reg <= ctx_head_reg + {{(CtxW - 1) {1'b0}}, 1'b1};
        head_onehot_reg <= behind_onehot;
      end
      ctx_count_reg <= ctx_count_next;
    end
  end

  always @(posedge clk) begin
    ctx_closed_reg <= ctx_closed_next;
    ctx_ok_reg     <= ctx_ok_next;
    ctx_stale_reg  <= ctx_stale_next;
    if (insert) begin
      ctx_piece_reg[ctx_tail_reg]     <= s2_piece;
      ctx_tag_reg[ctx_tail_reg]       <= s2_tag;
      ctx_chained_reg[ctx_tail_reg]   <= s2_chained;
      ctx_base_reg[ctx_tail_reg]      <= s2_base;
      ctx_data_reg[ctx_tail_reg]      <= s2_with_data;
      ctx_final_reg[ctx_tail_reg]     <= s2_final;
      ctx_status_reg[ctx_tail_reg]    <= s2_status;
      ctx_received_reg[ctx_tail_reg]  <= s2_new_received;
      ctx_next_byte_reg[ctx_tail_reg] <= s2_new_next_byte;
      ctx_expected_reg[ctx_tail_reg]  <= s2_new_expected;
      ctx_row_lo_reg[ctx_tail_reg]    <= s2_row_lo;
      ctx_row_hi_reg[ctx_tail_reg]    <= s2_row_hi;
    end
  end

  // Stage 3: rotate the beat into address lanes and write the rows
  ipn_cpl_writer #(
      .CTX_W(CtxW)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .s2_valid      (s2_valid),
      .s2_eop        (s2_eop),
      .s2_data       (s2_data),
      .s2_start      (s2_start),
      .s2_allowed    (insert & s2_ok & s2_with_data),
      .s2_piece      (s2_piece),
      .s2_ctx        (ctx_tail_reg),
      .s2_rotate     (rotate),
      .s2_first_row  (first_row),
      .s2_first_wraps(first_wraps),
      .s2_last_rel   (last_rel),
      .kill_valid    (kill_valid),
      .kill_piece    (kill_piece),
      .closed_valid  (closed_valid),
      .closed_ctx    (closed_ctx),
      .even_wr_en    (even_wr_en),
      .even_wr_addr  (even_wr_addr),
      .even_wr_data  (even_wr_data),
      .odd_wr_en     (odd_wr_en),
      .odd_wr_addr   (odd_wr_addr),
      .odd_wr_data   (odd_wr_data)
  );

  // The timeout leaves the walker's piece alone while a completion of it is in flight
  reg walk_ctx_busy;

  always @(*) begin
    walk_ctx_busy = 1'b0;
    for (i = 0; i < CtxDepth; i = i + 1) begin
      walk_ctx_busy = walk_ctx_busy | (ctx_valid_reg[i] & (ctx_piece_reg[i] == walk_piece));
    end
  end

  assign walk_busy = walk_ctx_busy | (s2_valid & s2_sop & (s2_piece == walk_piece)) |
      (s1_start & (lookup_piece == walk_piece));

  // A record belongs to the i-th oldest completion, which is in the list or still in stage
  // 2 or 1 when its record came early
  reg [`IPN_PIECES-1:0] ended;
  // The compares of the record count with the context count are made a cycle ahead
  wire [RecW:0] early_next = rec_count_next - ctx_count_next;
  reg rec_ahead_reg;
  reg early_one_reg;
  reg early_two_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ahead_reg <= 1'b0;
      early_one_reg <= 1'b0;
      early_two_reg <= 1'b0;
    end else begin
      rec_ahead_reg <= (rec_count_next > ctx_count_next);
      early_one_reg <= (early_next > {{RecW{1'b0}}, 1'b0});
      early_two_reg <= (early_next > {{RecW{1'b0}}, 1'b1});
    end
  end

  wire s2_early = s2_valid & s2_sop & rec_ahead_reg;
  wire s1_early = s1_start & ((s2_valid & s2_sop) ? early_two_reg : early_one_reg);

  always @(*) begin
    ended = {`IPN_PIECES{1'b0}};
    for (i = 0; i < CtxDepth; i = i + 1) begin
      if (ctx_valid_reg[i] && ctx_recorded_reg[i]) begin
        ended[ctx_piece_reg[i]] = 1'b1;
      end
    end
    if (s2_early) ended[s2_piece] = 1'b1;
    if (s1_early) ended[lookup_piece] = 1'b1;
  end

  assign ended_pieces = ended;

  // Events: unexpected completions and accepted poisoned ones
  reg                        ev_valid_reg;
  reg  [`IPN_ERR_TYPE_W-1:0] ev_err_type_reg;
  reg  [  `IPN_REASON_W-1:0] ev_reason_reg;
  reg  [     CplHeaderW-1:0] ev_header_reg;
  reg                        ev_epoch_reg;

  wire                       unexpected = commit_fail & ~rec_head_malformed;
  wire                       poisoned_ok = head_ready & pass & commit_poison & ~commit_orphan;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= unexpected | poisoned_ok;
    end
  end

  always @(posedge clk) begin
    ev_err_type_reg <= unexpected ? `IPN_ERR_UNEXPECTED_CPL : `IPN_ERR_POISONED;
    ev_reason_reg   <= unexpected ? `IPN_REASON_UNEXPECTED_CPL : `IPN_REASON_POISONED;
    ev_header_reg   <= rec_head_header;
    ev_epoch_reg    <= commit_epoch;
  end

  assign ev_valid    = ev_valid_reg;
  assign ev_err_type = ev_err_type_reg;
  assign ev_reason   = ev_reason_reg;
  assign ev_header   = {{(`IPN_HDR_W - CplHeaderW) {1'b0}}, ev_header_reg};
  assign ev_epoch    = ev_epoch_reg;

  // Live bit of every context
  // A context's live bit equals what the tracker would find now for its piece: waiting,
  // and holding the context's tag. It is formed when the context is inserted and follows
  // every event that can change either, so the commit needs no read of the piece arrays.
  // The walker's releases are left out: it times out no piece with a completion in the
  // list or in stage 2, and releases without a timeout only pieces that no longer wait.
  wire [`IPN_PIECES-1:0] flush_clears = flush_pieces & ~ended;

  function automatic still_live(input reg live, input reg [`IPN_PIECE_W-1:0] piece,
                                input reg [`IPN_TAG_W-1:0] tag);
    if (alloc_valid && alloc_index == piece) begin
      still_live = alloc_live && (alloc_tag == tag);
    end else begin
      still_live = live && !flush_clears[piece] && !(commit_frees && head_piece_reg == piece);
    end
  endfunction

  wire insert_live = insert_waiting && (insert_tag == s2_tag);

  assign insert_piece = s2_piece;

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      ctx_live_reg[i] <= still_live(ctx_live_reg[i], ctx_piece_reg[i], ctx_tag_reg[i]);
    end
    if (insert) begin
      ctx_live_reg[ctx_tail_reg] <= still_live(insert_live, s2_piece, s2_tag);
    end
  end

endmodule
