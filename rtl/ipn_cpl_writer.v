// Stage 3 of completion intake: the beats of a checked completion, rotated into the
// completion buffer's address lanes and written a row at a time to the even and odd banks.
// A beat can close the row it started and, on the end beat, a second row of the other
// parity, so both banks may take a write in one cycle.

`include "ipn_defs.vh"

module ipn_cpl_writer #(
    parameter integer CTX_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Stage-2 beat and the placement of its completion on the start beat
    input wire                               s2_valid,
    input wire                               s2_eop,
    input wire [            `IPN_DATA_W-1:0] s2_data,
    input wire                               s2_start,
    input wire                               s2_allowed,
    input wire [           `IPN_PIECE_W-1:0] s2_piece,
    input wire [                  CTX_W-1:0] s2_ctx,
    input wire [         `IPN_DW_LANE_W-1:0] s2_rotate,
    input wire [        `IPN_CBUF_ROW_W-1:0] s2_first_row,
    input wire                               s2_first_wraps,
    input wire [`IPN_LEN_W-`IPN_DW_LANE_W:0] s2_last_rel,

    // A piece lost its tag, so its beats stop writing
    input wire                    kill_valid,
    input wire [`IPN_PIECE_W-1:0] kill_piece,

    // End beat of the completion in this stage
    output wire             closed_valid,
    output wire [CTX_W-1:0] closed_ctx,

    output wire                       even_wr_en,
    output wire [`IPN_CBUF_ROW_W-2:0] even_wr_addr,
    output wire [    `IPN_DATA_W-1:0] even_wr_data,
    output wire                       odd_wr_en,
    output wire [`IPN_CBUF_ROW_W-2:0] odd_wr_addr,
    output wire [    `IPN_DATA_W-1:0] odd_wr_data
);

  localparam integer Lanes = `IPN_DW_PER_BEAT;
  localparam integer LaneW = `IPN_DW_LANE_W;
  localparam integer RelW = `IPN_LEN_W + 1 - LaneW;

  integer                       i;

  // Write context of the beat in stage 3
  reg                           s3_valid_reg;
  reg                           s3_eop_reg;
  reg     [    `IPN_DATA_W-1:0] s3_data_reg;
  reg                           wr_allowed_reg;
  reg     [   `IPN_PIECE_W-1:0] wr_piece_reg;
  reg     [          CTX_W-1:0] wr_ctx_reg;
  reg     [          LaneW-1:0] wr_rotate_reg;
  reg     [`IPN_CBUF_ROW_W-1:0] wr_row_reg;
  reg     [             RelW:0] wr_rel_reg;
  reg     [           RelW-1:0] wr_last_rel_reg;
  reg     [    `IPN_DATA_W-1:0] carry_reg;

  wire                          kill_write = kill_valid & (kill_piece == wr_piece_reg);
  wire                          s2_kill = kill_valid & (kill_piece == s2_piece);

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg   <= 1'b0;
      wr_allowed_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid;
      if (s2_start) begin
        wr_allowed_reg <= s2_allowed & ~s2_kill;
      end else if (kill_write) begin
        wr_allowed_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    s3_eop_reg  <= s2_eop;
    s3_data_reg <= s2_data;
    if (s2_start) begin
      wr_piece_reg    <= s2_piece;
      wr_ctx_reg      <= s2_ctx;
      wr_rotate_reg   <= s2_rotate;
      wr_row_reg      <= s2_first_row;
      wr_rel_reg      <= {{RelW{1'b0}}, ~s2_first_wraps};
      wr_last_rel_reg <= s2_last_rel;
    end else if (s3_valid_reg) begin
      wr_row_reg <= wr_row_reg + {{(`IPN_CBUF_ROW_W - 1) {1'b0}}, 1'b1};
      if (wr_rel_reg != {(RelW + 1) {1'b1}}) begin
        wr_rel_reg <= wr_rel_reg + {{RelW{1'b0}}, 1'b1};
      end
    end
  end

  assign closed_valid = s3_valid_reg & s3_eop_reg;
  assign closed_ctx   = wr_ctx_reg;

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

endmodule
