// Stages 1 and 2 of completion intake. The start beat's tag is looked up in the tracker
// and its header decoded in stage 1, and stage 2 holds the piece read for it. Stage 2
// checks the header against the bytes the piece still expects, taking the youngest
// pending completion of the same piece as if it had passed, and places the data in the
// completion buffer.

`include "ipn_defs.vh"

module ipn_cpl_check #(
    parameter integer CTX_DEPTH = 8,
    parameter integer CTX_W     = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [   `IPN_BUS_W-1:0] cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cfg_device,

    input wire                   beat_valid,
    input wire                   beat_sop,
    input wire                   beat_eop,
    input wire [`IPN_DATA_W-1:0] beat_data,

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

    // Commit of this cycle, which the piece read above does not see yet
    input wire                        commit_valid,
    input wire                        commit_pass,
    input wire [    `IPN_PIECE_W-1:0] commit_piece,
    input wire                        commit_data,
    input wire                        commit_complete,
    input wire [`IPN_REQ_BYTES_W-1:0] commit_received,

    // Pending completions of the stage-2 piece and their expected bytes, and the position
    // of the oldest context in the next cycle
    input wire [                 CTX_DEPTH-1:0] eligible,
    input wire [                 CTX_DEPTH-1:0] ctx_final,
    input wire [CTX_DEPTH*`IPN_REQ_BYTES_W-1:0] ctx_next_bytes,
    input wire [CTX_DEPTH*`IPN_REQ_BYTES_W-1:0] ctx_expected,
    input wire [                     CTX_W-1:0] head_next,

    // Stage 1
    output wire s1_start,

    // Stage 2 beat
    output wire                   s2_valid,
    output wire                   s2_sop,
    output wire                   s2_eop,
    output wire [`IPN_DATA_W-1:0] s2_data,

    // Stage 2 outcome of the start beat
    output wire [       `IPN_TAG_W-1:0] s2_tag,
    output wire [     `IPN_PIECE_W-1:0] s2_piece,
    output wire                         s2_with_data,
    output wire [`IPN_CPL_STATUS_W-1:0] s2_status,
    output wire                         s2_ok,
    output wire                         s2_final,
    output wire [ `IPN_REQ_BYTES_W-1:0] s2_new_received,
    output wire [ `IPN_REQ_BYTES_W-1:0] s2_new_next_byte,
    output wire [ `IPN_REQ_BYTES_W-1:0] s2_new_expected,
    output wire [ `IPN_PIECE_ROW_W-1:0] s2_row_lo,
    output wire [ `IPN_PIECE_ROW_W-1:0] s2_row_hi,
    // Youngest pending completion of the piece that the check counted on
    output wire                         s2_chained,
    output wire [            CTX_W-1:0] s2_base,

    // Placement of the start beat in the buffer
    output wire [         `IPN_DW_LANE_W-1:0] rotate,
    output wire [        `IPN_CBUF_ROW_W-1:0] first_row,
    output wire                               first_wraps,
    output wire [`IPN_LEN_W-`IPN_DW_LANE_W:0] last_rel
);

  localparam integer CtxDepth = CTX_DEPTH;
  localparam integer CtxW = CTX_W;
  localparam integer BytesW = `IPN_REQ_BYTES_W;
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

  // The map is looked up with the low tag bits alone. A completion with a tag bit set above
  // the ones we issue (T9 or T8) belongs to no piece, so its hit is dropped here.
  wire [`IPN_REQ_TAG_W-1:0] s1_tag = {s1_dw0[23], s1_dw0[19], s1_dw2[15:8]};
  wire s1_upper_clear = (s1_tag >> `IPN_TAG_W) == {`IPN_REQ_TAG_W{1'b0}};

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
      s2_hit_reg <= lookup_hit & s1_upper_clear;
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

  // One-hot pick of the youngest eligible context. younger_reg[k*CtxDepth+j] is set when
  // context k is younger than context j, and follows the head a cycle ahead.
  reg [CtxDepth*CtxDepth-1:0] younger_reg;
  reg [CtxDepth-1:0] pick;
  reg [CtxDepth-1:0] younger_than;
  reg [CtxW-1:0] age_k;
  reg [CtxW-1:0] age_j;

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
        spec_final     = spec_final | ctx_final[i];
        spec_next_byte = spec_next_byte | ctx_next_bytes[i*BytesW+:BytesW];
        spec_expected  = spec_expected | ctx_expected[i*BytesW+:BytesW];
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
  assign s2_ok = s2_head_ok_reg & s2_hit_reg & base_waiting & (s2_bc_reg == expected) &
      (s2_la_reg == next_la) & data_ok;
  assign s2_final = ~s2_with_data_reg | last_cpl;
  assign s2_new_received = s2_final ? s2_bytes_reg : end_bytes;
  assign s2_new_next_byte = s2_final ? piece_end_byte : end_byte;
  assign s2_new_expected = s2_final ? {BytesW{1'b0}} : left_bytes;

  // Placement in the buffer, in DWs modulo the buffer size. The header's three DWs lead the
  // first beat, so lane 3 of the beat lands on the first data lane, and the row of the
  // beat's lane 0 comes from the sum less three.
  wire [LaneW-1:0] first_lane = granule_dw[LaneW-1:0] + start_dw[LaneW-1:0];
  assign first_wraps = (first_lane < HeaderDws);
  wire [BufferDwW-1:0] beat_dw = granule_dw_less_header +
      {{(BufferDwW - BytesW + 2) {1'b0}}, start_dw};
  assign first_row = beat_dw[BufferDwW-1:LaneW];
  assign rotate = beat_dw[LaneW-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`IPN_LEN_W:0] last_lane = {{(`IPN_LEN_W + 1 - LaneW) {1'b0}}, first_lane} +
      last_lane_offset;
  wire [BytesW-1:0] start_in_piece = start_dw_wide + addr_dw;
  wire [BytesW-1:0] end_in_piece = start_dw_wide + last_in_granules;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RelW-1:0] last_rel_max = {{(RelW - 1) {1'b1}}, 1'b0};
  assign last_rel = (last_lane[`IPN_LEN_W:LaneW] > last_rel_max) ? last_rel_max :
      last_lane[`IPN_LEN_W:LaneW];

  assign s1_start = s1_valid_reg & s1_sop_reg;
  assign s2_valid = s2_valid_reg;
  assign s2_sop = s2_sop_reg;
  assign s2_eop = s2_eop_reg;
  assign s2_data = s2_data_reg;
  assign s2_tag = s2_tag_reg;
  assign s2_piece = s2_piece_reg;
  assign s2_with_data = s2_with_data_reg;
  assign s2_status = s2_status_reg;
  assign s2_row_lo = start_in_piece[LaneW+RowW-1:LaneW];
  assign s2_row_hi = end_in_piece[LaneW+RowW-1:LaneW];
  assign s2_chained = spec_found;
  assign s2_base = spec_index;

endmodule
