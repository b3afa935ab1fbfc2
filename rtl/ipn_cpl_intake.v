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
    output wire [    `IPN_PIECE_W-1:0] piece_index,
    input  wire                        piece_waiting,
    input  wire [  `IPN_GRANULE_W-1:0] piece_granule,
    input  wire [                 5:0] piece_addr_dw,
    input  wire [                 1:0] piece_first_byte,
    input  wire [        `IPN_LEN_W:0] piece_length,
    input  wire [`IPN_REQ_BYTES_W-1:0] piece_bytes,
    input  wire [`IPN_REQ_BYTES_W-1:0] piece_received,

    // Commit toward the tracker, with its live check of the piece
    output wire                         commit_valid,
    output wire                         commit_pass,
    output wire [     `IPN_PIECE_W-1:0] commit_piece,
    output wire [       `IPN_TAG_W-1:0] commit_tag,
    input  wire                         commit_live,
    input  wire                         commit_orphan,
    // Epoch of the piece that holds the completion's tag, zero when none does
    input  wire                         commit_epoch,
    output wire                         commit_data,
    output wire [`IPN_CPL_STATUS_W-1:0] commit_status,
    output wire                         commit_complete,
    output wire [ `IPN_REQ_BYTES_W-1:0] commit_received,
    output wire [       `IPN_SEQ_W-1:0] commit_stamp,
    output wire                         commit_poison,
    output wire [                  6:0] commit_row_lo,
    output wire [                  6:0] commit_row_hi,

    // A piece lost its tag to a timeout or a flush, so its beats stop writing
    input wire                    kill_valid,
    input wire [`IPN_PIECE_W-1:0] kill_piece,

    // Pieces with a completion between lookup and commit, for the timeout, and those whose
    // completion has also delivered its record, which a flush must wait for
    output wire [`IPN_PIECES-1:0] busy_pieces,
    output wire [`IPN_PIECES-1:0] ended_pieces,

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
  localparam integer RecDepth = 8;
  localparam integer RecW = 3;
  localparam integer BytesW = `IPN_REQ_BYTES_W;
  localparam integer RecordW = 3 * 32 + 2 + `IPN_SEQ_W;
  localparam integer Lanes = `IPN_DW_PER_BEAT;

  integer                   i;
  integer                   j;

  // Stage 1: beat and header registered, tag lookup in flight
  reg                       s1_valid_reg;
  reg                       s1_sop_reg;
  reg                       s1_eop_reg;
  reg     [`IPN_DATA_W-1:0] s1_data_reg;

  assign lookup_valid = beat_valid & beat_sop;
  assign lookup_tag   = beat_data[64+8+:`IPN_TAG_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= beat_valid;
    end
  end

  always @(posedge clk) begin
    s1_sop_reg  <= beat_sop;
    s1_eop_reg  <= beat_eop;
    s1_data_reg <= beat_data;
  end

  // Header fields of the stage-1 start beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] s1_dw0 = s1_data_reg[31:0];
  wire [31:0] s1_dw1 = s1_data_reg[63:32];
  wire [31:0] s1_dw2 = s1_data_reg[95:64];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] own_id = {cfg_bus, cfg_device, 3'b000};
  wire s1_is_cpl = (s1_dw0[28:24] == `IPN_TYPE_CPL);
  wire s1_fmt_data = (s1_dw0[31:29] == `IPN_FMT_3DW_DATA);
  wire s1_fmt_nodata = (s1_dw0[31:29] == `IPN_FMT_3DW_NODATA);
  wire [`IPN_CPL_STATUS_W-1:0] s1_status = s1_dw1[15:13];
  wire s1_sc_ok = s1_fmt_data & (s1_status == `IPN_CPL_SC);
  wire                         s1_kind_ok = s1_is_cpl & (s1_sc_ok |
      (s1_fmt_nodata & ((s1_status == `IPN_CPL_UR) | (s1_status == `IPN_CPL_CA))));

  assign piece_index = lookup_piece;

  // Stage 2: piece fields registered
  reg                         s2_valid_reg;
  reg                         s2_sop_reg;
  reg                         s2_eop_reg;
  reg [      `IPN_DATA_W-1:0] s2_data_reg;
  reg                         s2_head_ok_reg;
  reg                         s2_with_data_reg;
  reg [`IPN_CPL_STATUS_W-1:0] s2_status_reg;
  reg [         `IPN_LEN_W:0] s2_len_reg;
  reg [                 12:0] s2_bc_reg;
  reg [                  6:0] s2_la_reg;
  reg [       `IPN_TAG_W-1:0] s2_tag_reg;
  reg                         s2_hit_reg;
  reg [     `IPN_PIECE_W-1:0] s2_piece_reg;
  reg                         s2_waiting_reg;
  reg [   `IPN_GRANULE_W-1:0] s2_granule_reg;
  reg [                  5:0] s2_addr_dw_reg;
  reg [                  1:0] s2_first_byte_reg;
  reg [         `IPN_LEN_W:0] s2_length_reg;
  reg [           BytesW-1:0] s2_bytes_reg;
  reg [           BytesW-1:0] s2_received_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_sop_reg  <= s1_sop_reg;
    s2_eop_reg  <= s1_eop_reg;
    s2_data_reg <= s1_data_reg;
    if (s1_valid_reg & s1_sop_reg) begin
      s2_head_ok_reg    <= s1_kind_ok & (s1_dw2[31:16] == own_id);
      s2_with_data_reg  <= s1_fmt_data;
      s2_status_reg     <= s1_status;
      s2_len_reg        <= {s1_dw0[9:0] == 10'd0, s1_dw0[9:0]};
      s2_bc_reg         <= {s1_dw1[11:0] == 12'd0, s1_dw1[11:0]};
      s2_la_reg         <= s1_dw2[6:0];
      s2_tag_reg        <= s1_dw2[15:8];
      s2_hit_reg        <= lookup_hit;
      s2_piece_reg      <= lookup_piece;
      s2_waiting_reg    <= piece_waiting;
      s2_granule_reg    <= piece_granule;
      s2_addr_dw_reg    <= piece_addr_dw;
      s2_first_byte_reg <= piece_first_byte;
      s2_length_reg     <= piece_length;
      s2_bytes_reg      <= piece_bytes;
      s2_received_reg   <= piece_received;
      // A commit in this cycle lands in the flops too late for the read above
      if (commit_valid & commit_pass & (commit_piece == lookup_piece)) begin
        if (commit_data) s2_received_reg <= commit_received;
        s2_waiting_reg <= commit_data & ~commit_complete;
      end
    end
  end

  // Context list: completions from stage 2 until their commit
  reg [CtxDepth-1:0] ctx_valid_reg;
  reg [`IPN_PIECE_W-1:0] ctx_piece_reg[0:CtxDepth-1];
  reg [`IPN_TAG_W-1:0] ctx_tag_reg[0:CtxDepth-1];
  reg [CtxDepth-1:0] ctx_ok_reg;
  reg [CtxDepth-1:0] ctx_stale_reg;
  reg [CtxDepth-1:0] ctx_chained_reg;
  reg [CtxW-1:0] ctx_base_reg[0:CtxDepth-1];
  reg [CtxDepth-1:0] ctx_closed_reg;
  reg [CtxDepth-1:0] ctx_data_reg;
  reg [CtxDepth-1:0] ctx_final_reg;
  reg [`IPN_CPL_STATUS_W-1:0] ctx_status_reg[0:CtxDepth-1];
  reg [BytesW-1:0] ctx_received_reg[0:CtxDepth-1];
  reg [6:0] ctx_row_lo_reg[0:CtxDepth-1];
  reg [6:0] ctx_row_hi_reg[0:CtxDepth-1];
  reg [CtxW-1:0] ctx_head_reg;
  reg [CtxW-1:0] ctx_tail_reg;

  // A completion whose record already said malformed will fail, so the next one is checked
  // without it. The records wait in order, so the i-th oldest context owns the i-th record.
  // The flag is kept per context and registered, a cycle behind the record FIFO.
  reg [CtxDepth-1:0] known_malformed_reg;

  // Speculative state of the stage-2 piece: the youngest pending completion that passed
  reg spec_found;
  reg [CtxW-1:0] spec_index;
  reg spec_final;
  reg [BytesW-1:0] spec_received;

  // The piece compares are made a cycle ahead against the stage-1 piece, with the piece
  // of the context being inserted in that cycle, to keep this search short
  reg [CtxDepth-1:0] same_piece_reg;
  wire insert;

  // Commit of the oldest context in this cycle
  wire head_ready;

  // One-hot pick of the youngest eligible context. younger_reg[k*CtxDepth+j] is set when
  // context k is younger than context j, and follows the head a cycle ahead.
  reg [CtxDepth*CtxDepth-1:0] younger_reg;
  reg [CtxDepth-1:0] eligible;
  reg [CtxDepth-1:0] pick;
  reg [CtxDepth-1:0] younger_than;
  reg [CtxW-1:0] age_k;
  reg [CtxW-1:0] age_j;
  wire [CtxW-1:0] head_next = ctx_head_reg + {{(CtxW - 1) {1'b0}}, head_ready};

  reg [CtxDepth*CtxDepth-1:0] younger_next;

  always @(*) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      for (j = 0; j < CtxDepth; j = j + 1) begin
        age_k = i[CtxW-1:0] - head_next;
        age_j = j[CtxW-1:0] - head_next;
        younger_next[i*CtxDepth+j] = (age_k > age_j);
      end
    end
  end

  always @(posedge clk) begin
    younger_reg <= younger_next;
  end

  always @(*) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      eligible[i] = ctx_valid_reg[i] & ctx_ok_reg[i] & ~ctx_stale_reg[i] & same_piece_reg[i] &
          ~known_malformed_reg[i];
    end
    for (j = 0; j < CtxDepth; j = j + 1) begin
      for (i = 0; i < CtxDepth; i = i + 1) begin
        younger_than[i] = younger_reg[i*CtxDepth+j];
      end
      pick[j] = eligible[j] & ~|(eligible & younger_than);
    end
    spec_found    = |eligible;
    spec_index    = {CtxW{1'b0}};
    spec_final    = 1'b0;
    spec_received = spec_found ? {BytesW{1'b0}} : s2_received_reg;
    for (i = 0; i < CtxDepth; i = i + 1) begin
      if (pick[i]) begin
        spec_index    = spec_index | i[CtxW-1:0];
        spec_final    = spec_final | ctx_final_reg[i];
        spec_received = spec_received | ctx_received_reg[i];
      end
    end
  end

  wire base_waiting = s2_waiting_reg & ~(spec_found & spec_final);

  // Checks of the stage-2 start beat against the expected bytes
  wire [BytesW-1:0] base = spec_received;
  wire [BytesW-1:0] expected = s2_bytes_reg - base;
  wire [BytesW-1:0] next_byte = {{(BytesW - 2) {1'b0}}, s2_first_byte_reg} + base;
  wire [BytesW-3:0] start_dw = next_byte[BytesW-1:2];
  wire [6:0] next_la = {s2_addr_dw_reg[4:0], 2'b00} + next_byte[6:0];
  wire [BytesW-1:0] end_dw = {2'b00, start_dw} + {{(BytesW - `IPN_LEN_W - 1) {1'b0}}, s2_len_reg};
  wire [BytesW-1:0] length_dw = {{(BytesW - `IPN_LEN_W - 1) {1'b0}}, s2_length_reg};
  wire [BytesW-1:0] end_in_granules = end_dw + {{(BytesW - 6) {1'b0}}, s2_addr_dw_reg};
  wire last_cpl = (end_dw == length_dw);
  wire fits = (end_dw <= length_dw);
  wire aligned = last_cpl | (end_in_granules[3:0] == 4'd0);
  wire [BytesW-1:0] end_bytes = {end_dw[BytesW-3:0], 2'b00} -
      {{(BytesW - 2) {1'b0}}, s2_first_byte_reg};
  wire data_ok = s2_with_data_reg ? (fits & aligned) : 1'b1;
  wire s2_ok = s2_head_ok_reg & s2_hit_reg & base_waiting & (s2_bc_reg == expected) &
      (s2_la_reg == next_la) & data_ok;
  wire s2_final = ~s2_with_data_reg | last_cpl;
  wire [BytesW-1:0] s2_new_received = (~s2_with_data_reg | last_cpl) ? s2_bytes_reg : end_bytes;

  // Placement in the buffer, in DWs modulo the buffer size
  wire [12:0] first_dw = {s2_granule_reg, 6'd0} + {7'd0, s2_addr_dw_reg} + {2'd0, start_dw};
  wire first_wraps = (first_dw[3:0] < 4'd3);
  wire [`IPN_CBUF_ROW_W-1:0] first_row = first_dw[12:4] - {8'd0, first_wraps};
  wire [3:0] rotate = first_dw[3:0] + 4'd13;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] last_lane = {7'd0, first_dw[3:0]} + s2_len_reg - 11'd1;
  wire [BytesW-1:0] start_in_piece = {2'b00, start_dw} + {{(BytesW - 6) {1'b0}}, s2_addr_dw_reg};
  wire [BytesW-1:0] end_in_piece = end_in_granules - {{(BytesW - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] last_rel = (last_lane[10:4] > 7'd126) ? 7'd126 : last_lane[10:4];

  wire s2_start = s2_valid_reg & s2_sop_reg;

  // While Y is in reset its parser sends no more records, so a completion without its record
  // is dropped here, and the ones whose records arrived still commit. A start beat that was
  // in stage 1 during the reset is judged the same way one cycle later.
  reg [CtxW:0] ctx_count_reg;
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
  reg [RecordW-1:0] rec_fifo_reg[0:RecDepth-1];
  reg [RecW-1:0] rec_head_reg;
  reg [RecW-1:0] rec_tail_reg;
  reg [RecW:0] rec_count_reg;
  wire [RecordW-1:0] rec_head = rec_fifo_reg[rec_head_reg];
  wire rec_head_malformed = rec_head[0];
  wire rec_head_poisoned = rec_head[1];
  wire [`IPN_SEQ_W-1:0] rec_head_stamp = rec_head[2+:`IPN_SEQ_W];
  wire [95:0] rec_head_header = rec_head[RecordW-1-:96];

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      same_piece_reg[i] <= (insert && ctx_tail_reg == i[CtxW-1:0]) ?
          (s2_piece_reg == lookup_piece) : (ctx_piece_reg[i] == lookup_piece);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      known_malformed_reg[ctx_head_reg+i[CtxW-1:0]] <= (i < rec_count_reg) &&
          rec_fifo_reg[rec_head_reg+i[RecW-1:0]][0];
    end
  end

  assign head_ready = ctx_valid_reg[ctx_head_reg] & (rec_count_reg != {(RecW + 1) {1'b0}}) &
      (ctx_closed_reg[ctx_head_reg] | rec_head_malformed);
  wire pass = ctx_ok_reg[ctx_head_reg] & ~ctx_stale_reg[ctx_head_reg] & ~rec_head_malformed &
      commit_live;

  assign commit_valid    = head_ready;
  assign commit_pass     = pass;
  assign commit_piece    = ctx_piece_reg[ctx_head_reg];
  assign commit_tag      = ctx_tag_reg[ctx_head_reg];
  assign commit_data     = ctx_data_reg[ctx_head_reg];
  assign commit_status   = ctx_status_reg[ctx_head_reg];
  assign commit_complete = ctx_final_reg[ctx_head_reg] & ctx_data_reg[ctx_head_reg];
  assign commit_received = ctx_received_reg[ctx_head_reg];
  assign commit_stamp    = rec_head_stamp;
  assign commit_poison   = rec_head_poisoned & ctx_data_reg[ctx_head_reg];
  assign commit_row_lo   = ctx_row_lo_reg[ctx_head_reg];
  assign commit_row_hi   = ctx_row_hi_reg[ctx_head_reg];

  wire commit_fail = head_ready & ~pass;

  // Record FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_head_reg  <= {RecW{1'b0}};
      rec_tail_reg  <= {RecW{1'b0}};
      rec_count_reg <= {(RecW + 1) {1'b0}};
    end else begin
      rec_tail_reg  <= rec_tail_reg + {{(RecW - 1) {1'b0}}, rec_valid};
      rec_head_reg  <= rec_head_reg + {{(RecW - 1) {1'b0}}, head_ready};
      rec_count_reg <= rec_count_reg + {{RecW{1'b0}}, rec_valid} - {{RecW{1'b0}}, head_ready};
    end
  end

  always @(posedge clk) begin
    if (rec_valid) begin
      rec_fifo_reg[rec_tail_reg] <= {rec_header[95:0], rec_stamp, rec_poisoned, rec_malformed};
    end
  end

  // Write context of the beat in stage 3
  reg                        s3_valid_reg;
  reg                        s3_eop_reg;
  reg  [    `IPN_DATA_W-1:0] s3_data_reg;
  reg                        wr_allowed_reg;
  reg  [   `IPN_PIECE_W-1:0] wr_piece_reg;
  reg  [           CtxW-1:0] wr_ctx_reg;
  reg  [                3:0] wr_rotate_reg;
  reg  [`IPN_CBUF_ROW_W-1:0] wr_row_reg;
  reg  [                7:0] wr_rel_reg;
  reg  [                6:0] wr_last_rel_reg;
  reg  [    `IPN_DATA_W-1:0] carry_reg;

  wire                       kill_write = kill_valid & (kill_piece == wr_piece_reg);
  wire                       s2_kill = kill_valid & (kill_piece == s2_piece_reg);

  // Context list update
  assign insert = s2_start &
      ((port_rst_n & ~s2_before_reset_reg) | (ctx_count_reg < rec_count_reg));
  assign drop = ~port_rst_n & (ctx_count_reg > rec_count_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= {CtxDepth{1'b0}};
      ctx_head_reg  <= {CtxW{1'b0}};
      ctx_tail_reg  <= {CtxW{1'b0}};
      ctx_count_reg <= {(CtxW + 1) {1'b0}};
    end else begin
      if (insert) begin
        ctx_valid_reg[ctx_tail_reg] <= 1'b1;
        ctx_tail_reg                <= ctx_tail_reg + {{(CtxW - 1) {1'b0}}, 1'b1};
      end
      if (drop) begin
        for (i = 0; i < CtxDepth; i = i + 1) begin
          if (i >= rec_count_reg) ctx_valid_reg[ctx_head_reg+i[CtxW-1:0]] <= 1'b0;
        end
        ctx_tail_reg <= ctx_head_reg + rec_count_reg[CtxW-1:0];
      end
      if (head_ready) begin
        ctx_valid_reg[ctx_head_reg] <= 1'b0;
        ctx_head_reg                <= ctx_head_reg + {{(CtxW - 1) {1'b0}}, 1'b1};
      end
      // The record FIFO is as deep as the list, so both counts have the same width
      ctx_count_reg <= (drop ? rec_count_reg : ctx_count_reg + {{CtxW{1'b0}}, insert}) -
          {{CtxW{1'b0}}, head_ready};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      // A failed commit takes back the bytes it promised, so its followers fail too
      if (commit_fail && ctx_chained_reg[i] && ctx_base_reg[i] == ctx_head_reg) begin
        ctx_stale_reg[i] <= 1'b1;
      end
    end
    if (s3_valid_reg & s3_eop_reg) begin
      ctx_closed_reg[wr_ctx_reg] <= 1'b1;
    end
    if (insert) begin
      ctx_piece_reg[ctx_tail_reg]    <= s2_piece_reg;
      ctx_tag_reg[ctx_tail_reg]      <= s2_tag_reg;
      ctx_ok_reg[ctx_tail_reg]       <= s2_ok;
      ctx_chained_reg[ctx_tail_reg]  <= spec_found;
      ctx_base_reg[ctx_tail_reg]     <= spec_index;
      ctx_stale_reg[ctx_tail_reg]    <= spec_found & commit_fail & (spec_index == ctx_head_reg);
      ctx_closed_reg[ctx_tail_reg]   <= 1'b0;
      ctx_data_reg[ctx_tail_reg]     <= s2_with_data_reg;
      ctx_final_reg[ctx_tail_reg]    <= s2_final;
      ctx_status_reg[ctx_tail_reg]   <= s2_status_reg;
      ctx_received_reg[ctx_tail_reg] <= s2_new_received;
      ctx_row_lo_reg[ctx_tail_reg]   <= start_in_piece[10:4];
      ctx_row_hi_reg[ctx_tail_reg]   <= end_in_piece[10:4];
    end
  end

  // Stage 3: rotate the beat into address lanes and close rows
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg   <= 1'b0;
      wr_allowed_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      if (s2_start) begin
        wr_allowed_reg <= insert & s2_ok & s2_with_data_reg & ~s2_kill;
      end else if (kill_write) begin
        wr_allowed_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    s3_eop_reg  <= s2_eop_reg;
    s3_data_reg <= s2_data_reg;
    if (s2_start) begin
      wr_piece_reg    <= s2_piece_reg;
      wr_ctx_reg      <= ctx_tail_reg;
      wr_rotate_reg   <= rotate;
      wr_row_reg      <= first_row;
      wr_rel_reg      <= {7'd0, ~first_wraps};
      wr_last_rel_reg <= last_rel;
    end else if (s3_valid_reg) begin
      wr_row_reg <= wr_row_reg + {{(`IPN_CBUF_ROW_W - 1) {1'b0}}, 1'b1};
      if (wr_rel_reg != 8'hFF) begin
        wr_rel_reg <= wr_rel_reg + 8'd1;
      end
    end
  end

  // Lane L of the beat goes to lane L + rotate of the row
  wire [2*`IPN_DATA_W-1:0] doubled = {s3_data_reg, s3_data_reg};
  wire [  `IPN_DATA_W-1:0] rotated = doubled[(2*`IPN_DATA_W-1-32*wr_rotate_reg)-:`IPN_DATA_W];
  reg  [  `IPN_DATA_W-1:0] closed_row;

  always @(*) begin
    for (i = 0; i < Lanes; i = i + 1) begin
      closed_row[32*i+:32] = (i < wr_rotate_reg) ? carry_reg[32*i+:32] : rotated[32*i+:32];
    end
  end

  // wr_rel counts the row of this beat from the first data row, plus one
  wire row_a_valid = s3_valid_reg & wr_allowed_reg & ~kill_write & (wr_rel_reg != 8'd0) &
      (wr_rel_reg <= {1'b0, wr_last_rel_reg} + 8'd1);
  wire row_b_valid = s3_valid_reg & s3_eop_reg & wr_allowed_reg & ~kill_write &
      (wr_rel_reg <= {1'b0, wr_last_rel_reg});
  // Row B has the other parity, so its lowest bit is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`IPN_CBUF_ROW_W-1:0] row_b = wr_row_reg + {{(`IPN_CBUF_ROW_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      carry_reg <= rotated;
    end
  end

  // Write registers in front of the banks
  reg                        even_en_reg;
  reg                        odd_en_reg;
  reg  [`IPN_CBUF_ROW_W-2:0] even_addr_reg;
  reg  [`IPN_CBUF_ROW_W-2:0] odd_addr_reg;
  reg  [    `IPN_DATA_W-1:0] even_data_reg;
  reg  [    `IPN_DATA_W-1:0] odd_data_reg;

  wire                       a_odd = wr_row_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      even_en_reg <= 1'b0;
      odd_en_reg  <= 1'b0;
    end else begin
      even_en_reg <= a_odd ? row_b_valid : row_a_valid;
      odd_en_reg  <= a_odd ? row_a_valid : row_b_valid;
    end
  end

  always @(posedge clk) begin
    even_addr_reg <= a_odd ? row_b[`IPN_CBUF_ROW_W-1:1] : wr_row_reg[`IPN_CBUF_ROW_W-1:1];
    odd_addr_reg  <= a_odd ? wr_row_reg[`IPN_CBUF_ROW_W-1:1] : row_b[`IPN_CBUF_ROW_W-1:1];
    even_data_reg <= a_odd ? rotated : closed_row;
    odd_data_reg  <= a_odd ? closed_row : rotated;
  end

  assign even_wr_en   = even_en_reg;
  assign even_wr_addr = even_addr_reg;
  assign even_wr_data = even_data_reg;
  assign odd_wr_en    = odd_en_reg;
  assign odd_wr_addr  = odd_addr_reg;
  assign odd_wr_data  = odd_data_reg;

  // Pieces the timeout leaves alone this cycle
  reg [`IPN_PIECES-1:0] busy;

  always @(*) begin
    busy = {`IPN_PIECES{1'b0}};
    for (i = 0; i < CtxDepth; i = i + 1) begin
      if (ctx_valid_reg[i]) busy[ctx_piece_reg[i]] = 1'b1;
    end
    if (s2_valid_reg & s2_sop_reg) busy[s2_piece_reg] = 1'b1;
    if (s1_valid_reg & s1_sop_reg) busy[lookup_piece] = 1'b1;
  end

  assign busy_pieces = busy;

  // A record belongs to the i-th oldest completion, which is in the list or still in stage
  // 2 or 1 when its record came early
  reg [`IPN_PIECES-1:0] ended;
  reg [CtxW-1:0] ended_index;
  wire [RecW:0] early_records = rec_count_reg - ctx_count_reg;
  wire s2_early = s2_valid_reg & s2_sop_reg & (rec_count_reg > ctx_count_reg);
  wire s1_early = s1_valid_reg & s1_sop_reg &
      (early_records > {{RecW{1'b0}}, s2_valid_reg & s2_sop_reg});

  always @(*) begin
    ended = {`IPN_PIECES{1'b0}};
    for (i = 0; i < CtxDepth; i = i + 1) begin
      ended_index = ctx_head_reg + i[CtxW-1:0];
      if (ctx_valid_reg[ended_index] && (i < rec_count_reg)) begin
        ended[ctx_piece_reg[ended_index]] = 1'b1;
      end
    end
    if (s2_early) ended[s2_piece_reg] = 1'b1;
    if (s1_early) ended[lookup_piece] = 1'b1;
  end

  assign ended_pieces = ended;

  // Events: unexpected completions and accepted poisoned ones
  reg                        ev_valid_reg;
  reg  [`IPN_ERR_TYPE_W-1:0] ev_err_type_reg;
  reg  [  `IPN_REASON_W-1:0] ev_reason_reg;
  reg  [               95:0] ev_header_reg;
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
  assign ev_header   = {32'd0, ev_header_reg};
  assign ev_epoch    = ev_epoch_reg;

endmodule
