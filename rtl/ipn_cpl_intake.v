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
  localparam integer RecDepth = 8;
  localparam integer RecW = 3;
  localparam integer BytesW = `IPN_REQ_BYTES_W;
  localparam integer CplHeaderW = 3 * 32;
  localparam integer RecordW = CplHeaderW + 2 + `IPN_SEQ_W;
  localparam integer Lanes = `IPN_DW_PER_BEAT;
  localparam integer LaneW = `IPN_DW_LANE_W;
  localparam integer AddrDwW = `IPN_GRANULE_DW_W;
  localparam integer RowW = `IPN_PIECE_ROW_W;
  localparam integer BufferDwW = `IPN_CBUF_ROW_W + LaneW;
  localparam integer IdPadW = `IPN_RID_W - `IPN_BUS_W - `IPN_DEVICE_W;
  localparam integer RelW = `IPN_LEN_W + 1 - LaneW;
  localparam reg [LaneW-1:0] HeaderDws = 3;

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
  wire [`IPN_RID_W-1:0] own_id = {cfg_bus, cfg_device, {IdPadW{1'b0}}};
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
  reg [        `IPN_BCNT_W:0] s2_bc_reg;
  reg [     `IPN_LADDR_W-1:0] s2_la_reg;
  reg [       `IPN_TAG_W-1:0] s2_tag_reg;
  reg                         s2_hit_reg;
  reg [     `IPN_PIECE_W-1:0] s2_piece_reg;
  reg                         s2_waiting_reg;
  reg [   `IPN_GRANULE_W-1:0] s2_granule_reg;
  reg [          AddrDwW-1:0] s2_addr_dw_reg;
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
      s2_head_ok_reg <= s1_kind_ok & (s1_dw2[31:16] == own_id);
      s2_with_data_reg <= s1_fmt_data;
      s2_status_reg <= s1_status;
      s2_len_reg <= {s1_dw0[`IPN_LEN_W-1:0] == {`IPN_LEN_W{1'b0}}, s1_dw0[`IPN_LEN_W-1:0]};
      s2_bc_reg <= {s1_dw1[`IPN_BCNT_W-1:0] == {`IPN_BCNT_W{1'b0}}, s1_dw1[`IPN_BCNT_W-1:0]};
      s2_la_reg <= s1_dw2[`IPN_LADDR_W-1:0];
      s2_tag_reg <= s1_dw2[15:8];
      s2_hit_reg <= lookup_hit;
      s2_piece_reg <= lookup_piece;
      s2_waiting_reg <= piece_waiting;
      s2_granule_reg <= piece_granule;
      s2_addr_dw_reg <= piece_addr_dw;
      s2_first_byte_reg <= piece_first_byte;
      s2_length_reg <= piece_length;
      s2_bytes_reg <= piece_bytes;
      s2_received_reg <= piece_received;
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

  // Sums of the stage-2 piece that do not depend on the pick
  wire [BytesW-1:0] first_byte = {{(BytesW - 2) {1'b0}}, s2_first_byte_reg};
  wire [BytesW-1:0] addr_dw = {{(BytesW - AddrDwW) {1'b0}}, s2_addr_dw_reg};
  wire [BytesW-1:0] len_dw = {{(BytesW - `IPN_LEN_W - 1) {1'b0}}, s2_len_reg};
  wire [BytesW-1:0] length_dw = {{(BytesW - `IPN_LEN_W - 1) {1'b0}}, s2_length_reg};
  wire [BytesW-1:0] one = {{(BytesW - 1) {1'b0}}, 1'b1};
  wire [BytesW-1:0] base_next_byte = first_byte + s2_received_reg;
  wire [BytesW-1:0] base_expected = s2_bytes_reg - s2_received_reg;
  wire [BytesW-1:0] piece_end_byte = first_byte + s2_bytes_reg;
  wire [BytesW-1:0] len_bytes = {len_dw[BytesW-3:0], 2'b00};
  wire [BytesW-1:0] len_less_first_byte = len_bytes - first_byte;
  wire [BytesW-1:0] piece_end_less_len = piece_end_byte - len_bytes;
  wire [BytesW:0] length_less_len = {1'b0, length_dw} - {1'b0, len_dw};
  wire [BytesW-1:0] len_in_granules = len_dw + addr_dw;
  wire [BytesW-1:0] last_in_granules = len_in_granules - one;
  wire [BufferDwW-1:0] granule_dw = {s2_granule_reg, {AddrDwW{1'b0}}} +
      {{(BufferDwW - AddrDwW) {1'b0}}, s2_addr_dw_reg};
  wire [BufferDwW-1:0] granule_dw_less_header = granule_dw -
      {{(BufferDwW - LaneW) {1'b0}}, HeaderDws};
  wire [`IPN_LEN_W:0] last_lane_offset = s2_len_reg - {{`IPN_LEN_W{1'b0}}, 1'b1};

  // Speculative state of the stage-2 piece: the youngest pending completion that passed
  reg spec_found;
  reg [CtxW-1:0] spec_index;
  reg spec_final;
  reg [BytesW-1:0] spec_next_byte;
  reg [BytesW-1:0] spec_expected;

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
    spec_found     = |eligible;
    spec_index     = {CtxW{1'b0}};
    spec_final     = 1'b0;
    spec_next_byte = spec_found ? {BytesW{1'b0}} : base_next_byte;
    spec_expected  = spec_found ? {BytesW{1'b0}} : base_expected;
    for (i = 0; i < CtxDepth; i = i + 1) begin
      if (pick[i]) begin
        spec_index     = spec_index | i[CtxW-1:0];
        spec_final     = spec_final | ctx_final_reg[i];
        spec_next_byte = spec_next_byte | ctx_next_byte_reg[i];
        spec_expected  = spec_expected | ctx_expected_reg[i];
      end
    end
  end

  wire base_waiting = s2_waiting_reg & ~(spec_found & spec_final);

  // Checks of the stage-2 start beat against the expected bytes. Each context keeps the
  // next byte and the bytes still expected after it, so a single adder follows the pick.
  wire [BytesW-1:0] expected = spec_expected;
  wire [BytesW-1:0] next_byte = spec_next_byte;
  wire [BytesW-3:0] start_dw = next_byte[BytesW-1:2];
  wire [BytesW-1:0] start_dw_wide = {2'b00, start_dw};
  wire [`IPN_LADDR_W-1:0] next_la = {s2_addr_dw_reg[`IPN_LADDR_W-3:0], 2'b00} +
      next_byte[`IPN_LADDR_W-1:0];
  wire [BytesW-1:0] start_byte = {start_dw, 2'b00};
  wire [LaneW-1:0] end_lane = start_dw[LaneW-1:0] + len_in_granules[LaneW-1:0];
  // The end DW (start_dw + len_dw) is compared with the piece's length as start_dw against
  // the precomputed difference
  wire last_cpl = ({1'b0, start_dw_wide} == length_less_len);
  wire fits = ~length_less_len[BytesW] & (start_dw_wide <= length_less_len[BytesW-1:0]);
  wire aligned = last_cpl | (end_lane == {LaneW{1'b0}});
  wire [BytesW-1:0] end_byte = start_byte + len_bytes;
  wire [BytesW-1:0] end_bytes = start_byte + len_less_first_byte;
  wire [BytesW-1:0] left_bytes = piece_end_less_len - start_byte;
  wire data_ok = s2_with_data_reg ? (fits & aligned) : 1'b1;
  wire s2_ok = s2_head_ok_reg & s2_hit_reg & base_waiting & (s2_bc_reg == expected) &
      (s2_la_reg == next_la) & data_ok;
  wire s2_final = ~s2_with_data_reg | last_cpl;
  wire [BytesW-1:0] s2_new_received = s2_final ? s2_bytes_reg : end_bytes;
  wire [BytesW-1:0] s2_new_next_byte = s2_final ? piece_end_byte : end_byte;
  wire [BytesW-1:0] s2_new_expected = s2_final ? {BytesW{1'b0}} : left_bytes;

  // Placement in the buffer, in DWs modulo the buffer size. The header's three DWs lead the
  // first beat, so lane 3 of the beat lands on the first data lane, and the row of the
  // beat's lane 0 comes from the sum less three.
  wire [LaneW-1:0] first_lane = granule_dw[LaneW-1:0] + start_dw[LaneW-1:0];
  wire first_wraps = (first_lane < HeaderDws);
  wire [BufferDwW-1:0] beat_dw = granule_dw_less_header +
      {{(BufferDwW - BytesW + 2) {1'b0}}, start_dw};
  wire [`IPN_CBUF_ROW_W-1:0] first_row = beat_dw[BufferDwW-1:LaneW];
  wire [LaneW-1:0] rotate = beat_dw[LaneW-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`IPN_LEN_W:0] last_lane = {{(`IPN_LEN_W + 1 - LaneW) {1'b0}}, first_lane} +
      last_lane_offset;
  wire [BytesW-1:0] start_in_piece = start_dw_wide + addr_dw;
  wire [BytesW-1:0] end_in_piece = start_dw_wide + last_in_granules;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RelW-1:0] last_rel_max = {{(RelW - 1) {1'b1}}, 1'b0};
  wire [RelW-1:0] last_rel = (last_lane[`IPN_LEN_W:LaneW] > last_rel_max) ? last_rel_max :
      last_lane[`IPN_LEN_W:LaneW];

  wire s2_start = s2_valid_reg & s2_sop_reg;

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
  reg [RecordW-1:0] rec_fifo_reg[0:RecDepth-1];
  reg [RecW-1:0] rec_head_reg;
  reg [RecW-1:0] rec_tail_reg;
  reg [RecW:0] rec_count_reg;
  reg [RecDepth-1:0] rec_head_onehot_reg;
  wire [RecordW-3:0] rec_head_fields = rec_fifo_reg[rec_head_reg][RecordW-1:2];
  reg [RecDepth-1:0] rec_malformed_bits;
  reg [RecDepth-1:0] rec_poisoned_bits;

  always @(*) begin
    for (i = 0; i < RecDepth; i = i + 1) begin
      rec_malformed_bits[i] = rec_fifo_reg[i][0];
      rec_poisoned_bits[i]  = rec_fifo_reg[i][1];
    end
  end

  wire rec_head_malformed = |(rec_malformed_bits & rec_head_onehot_reg);
  wire rec_head_poisoned = |(rec_poisoned_bits & rec_head_onehot_reg);
  wire [`IPN_SEQ_W-1:0] rec_head_stamp = rec_head_fields[0+:`IPN_SEQ_W];
  wire [CplHeaderW-1:0] rec_head_header = rec_head_fields[RecordW-3-:CplHeaderW];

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

  assign head_ready = |(ctx_valid_reg & head_onehot_reg) & rec_waiting_reg &
      (|(ctx_closed_reg & head_onehot_reg) | rec_head_malformed);
  wire head_live = |(ctx_live_reg & head_onehot_reg);
  wire pass = |(ctx_ok_reg & head_onehot_reg) & ~|(ctx_stale_reg & head_onehot_reg) &
      ~rec_head_malformed & head_live;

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
    s2_piece_reg,
    s2_tag_reg,
    s2_with_data_reg,
    s2_final,
    s2_status_reg,
    s2_new_received,
    start_in_piece[LaneW+RowW-1:LaneW],
    end_in_piece[LaneW+RowW-1:LaneW]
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

  wire commit_fail = head_ready & ~pass;
  wire commit_frees = head_ready & pass & (~head_data_reg | head_final_reg);

  // Record FIFO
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
    end else begin
      ctx_recorded_reg <= recorded_next;
      rec_waiting_reg  <= (rec_count_next != {(RecW + 1) {1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_head_reg        <= {RecW{1'b0}};
      rec_head_onehot_reg <= {{(RecDepth - 1) {1'b0}}, 1'b1};
      rec_tail_reg        <= {RecW{1'b0}};
      rec_count_reg       <= {(RecW + 1) {1'b0}};
    end else begin
      if (head_ready) begin
        rec_head_onehot_reg <= {rec_head_onehot_reg[RecDepth-2:0], rec_head_onehot_reg[RecDepth-1]};
      end
      rec_tail_reg  <= rec_tail_reg + {{(RecW - 1) {1'b0}}, rec_valid};
      rec_head_reg  <= rec_head_reg + {{(RecW - 1) {1'b0}}, head_ready};
      rec_count_reg <= rec_count_next;
    end
  end

  always @(posedge clk) begin
    if (rec_valid) begin
      rec_fifo_reg[rec_tail_reg] <= {
        rec_header[CplHeaderW-1:0], rec_stamp, rec_poisoned, rec_malformed
      };
    end
  end

  // Write context of the beat in stage 3
  reg                        s3_valid_reg;
  reg                        s3_eop_reg;
  reg  [    `IPN_DATA_W-1:0] s3_data_reg;
  reg                        wr_allowed_reg;
  reg  [   `IPN_PIECE_W-1:0] wr_piece_reg;
  reg  [           CtxW-1:0] wr_ctx_reg;
  reg  [          LaneW-1:0] wr_rotate_reg;
  reg  [`IPN_CBUF_ROW_W-1:0] wr_row_reg;
  reg  [             RelW:0] wr_rel_reg;
  reg  [           RelW-1:0] wr_last_rel_reg;
  reg  [    `IPN_DATA_W-1:0] carry_reg;

  wire                       kill_write = kill_valid & (kill_piece == wr_piece_reg);
  wire                       s2_kill = kill_valid & (kill_piece == s2_piece_reg);

  // Context list update
  assign insert = s2_start &
      ((port_rst_n & ~s2_before_reset_reg) | (ctx_count_reg < rec_count_reg));
  assign drop = ~port_rst_n & (ctx_count_reg > rec_count_reg);
  // The record FIFO is as deep as the list, so both counts have the same width
  assign ctx_count_next = (drop ? rec_count_reg : ctx_count_reg + {{CtxW{1'b0}}, insert}) -
      {{CtxW{1'b0}}, head_ready};

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg   <= {CtxDepth{1'b0}};
      ctx_head_reg    <= {CtxW{1'b0}};
      head_onehot_reg <= {{(CtxDepth - 1) {1'b0}}, 1'b1};
      ctx_tail_reg    <= {CtxW{1'b0}};
      ctx_count_reg   <= {(CtxW + 1) {1'b0}};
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
        ctx_head_reg <= ctx_head_reg + {{(CtxW - 1) {1'b0}}, 1'b1};
        head_onehot_reg <= {head_onehot_reg[CtxDepth-2:0], head_onehot_reg[CtxDepth-1]};
      end
      ctx_count_reg <= ctx_count_next;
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
      ctx_piece_reg[ctx_tail_reg]     <= s2_piece_reg;
      ctx_tag_reg[ctx_tail_reg]       <= s2_tag_reg;
      ctx_ok_reg[ctx_tail_reg]        <= s2_ok;
      ctx_chained_reg[ctx_tail_reg]   <= spec_found;
      ctx_base_reg[ctx_tail_reg]      <= spec_index;
      ctx_stale_reg[ctx_tail_reg]     <= spec_found & commit_fail & (spec_index == ctx_head_reg);
      ctx_closed_reg[ctx_tail_reg]    <= 1'b0;
      ctx_data_reg[ctx_tail_reg]      <= s2_with_data_reg;
      ctx_final_reg[ctx_tail_reg]     <= s2_final;
      ctx_status_reg[ctx_tail_reg]    <= s2_status_reg;
      ctx_received_reg[ctx_tail_reg]  <= s2_new_received;
      ctx_next_byte_reg[ctx_tail_reg] <= s2_new_next_byte;
      ctx_expected_reg[ctx_tail_reg]  <= s2_new_expected;
      ctx_row_lo_reg[ctx_tail_reg]    <= start_in_piece[LaneW+RowW-1:LaneW];
      ctx_row_hi_reg[ctx_tail_reg]    <= end_in_piece[LaneW+RowW-1:LaneW];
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
      wr_rel_reg      <= {{RelW{1'b0}}, ~first_wraps};
      wr_last_rel_reg <= last_rel;
    end else if (s3_valid_reg) begin
      wr_row_reg <= wr_row_reg + {{(`IPN_CBUF_ROW_W - 1) {1'b0}}, 1'b1};
      if (wr_rel_reg != {(RelW + 1) {1'b1}}) begin
        wr_rel_reg <= wr_rel_reg + {{RelW{1'b0}}, 1'b1};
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
  wire row_a_valid = s3_valid_reg & wr_allowed_reg & ~kill_write &
      (wr_rel_reg != {(RelW + 1) {1'b0}}) &
      (wr_rel_reg <= {1'b0, wr_last_rel_reg} + {{RelW{1'b0}}, 1'b1});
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

  // The timeout leaves the walker's piece alone while a completion of it is in flight
  reg walk_ctx_busy;

  always @(*) begin
    walk_ctx_busy = 1'b0;
    for (i = 0; i < CtxDepth; i = i + 1) begin
      walk_ctx_busy = walk_ctx_busy | (ctx_valid_reg[i] & (ctx_piece_reg[i] == walk_piece));
    end
  end

  assign walk_busy = walk_ctx_busy | (s2_valid_reg & s2_sop_reg & (s2_piece_reg == walk_piece)) |
      (s1_valid_reg & s1_sop_reg & (lookup_piece == walk_piece));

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

  wire s2_early = s2_valid_reg & s2_sop_reg & rec_ahead_reg;
  wire s1_early = s1_valid_reg & s1_sop_reg & ((s2_valid_reg & s2_sop_reg) ? early_two_reg :
      early_one_reg);

  always @(*) begin
    ended = {`IPN_PIECES{1'b0}};
    for (i = 0; i < CtxDepth; i = i + 1) begin
      if (ctx_valid_reg[i] && ctx_recorded_reg[i]) begin
        ended[ctx_piece_reg[i]] = 1'b1;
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

  wire insert_live = insert_waiting && (insert_tag == s2_tag_reg);

  assign insert_piece = s2_piece_reg;

  always @(posedge clk) begin
    for (i = 0; i < CtxDepth; i = i + 1) begin
      ctx_live_reg[i] <= still_live(ctx_live_reg[i], ctx_piece_reg[i], ctx_tag_reg[i]);
    end
    if (insert) begin
      ctx_live_reg[ctx_tail_reg] <= still_live(insert_live, s2_piece_reg, s2_tag_reg);
    end
  end

endmodule
