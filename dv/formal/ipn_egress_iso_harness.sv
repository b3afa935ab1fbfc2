// Egress builder of the one-way sender on two copies: with no posted command from the flip
// condition on, the queue's flush, payload and row addresses never reach the TX stream

`include "ipn_defs.vh"

module ipn_egress_iso_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    // Cycle of the flip condition, and the cycle the mode goes live
    input wire enter,
    input wire go_live,

    // Arbiter, completion buffer and TX ready, shared by both copies
    input wire                                    cmd_valid,
    input wire                                    cmd_posted,
    input wire [                  `IPN_HDR_W-1:0] cmd_header,
    input wire                                    cmd_header_4dw,
    input wire [             `IPN_RCPL_LEN_W-1:0] cmd_length,
    input wire [                            63:0] cmd_data,
    input wire                                    cmd_last_piece,
    input wire [       `IPN_RCPL_DATA_CRED_W-1:0] cmd_data_credits,
    input wire                                    cmd_return,
    input wire                                    cmd_poison,
    input wire [             `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row,
    input wire [              `IPN_DW_LANE_W-1:0] cmd_cbuf_dw,
    input wire                                    discard_req,
    input wire [                 `IPN_DATA_W-1:0] cbuf_rd_data,
    input wire                                    m_tx_ready,

    // The queue toward this port is the receiver's: each copy has its own flush, payload
    // and head row once the mode is live
    input wire                                    flush_a,
    input wire [                 `IPN_DATA_W-1:0] pay_rd_data_a,
    input wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw_a,
    input wire                                    flush_b,
    input wire [                 `IPN_DATA_W-1:0] pay_rd_data_b,
    input wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw_b
);

  // Slot layout of the builder
  localparam integer LengthWidth = `IPN_RCPL_LEN_W;
  localparam integer RowWidth = (`IPN_CBUF_ROW_W > `IPN_PQ_ROW_W) ? `IPN_CBUF_ROW_W : `IPN_PQ_ROW_W;
  localparam integer LaneWidth = `IPN_DW_LANE_W;
  localparam integer FieldPosted = 0;
  localparam integer FieldCbuf = 4;
  localparam integer FieldFirstRow = 6 + LengthWidth;
  localparam integer FieldRows = FieldFirstRow + RowWidth;
  localparam integer FieldShift = FieldRows + 3;
  localparam integer FieldCredits = FieldShift + LaneWidth;
  localparam integer SlotWidth = FieldCredits + `IPN_RCPL_DATA_CRED_W + 64 + `IPN_HDR_W;

  // Reset: held in the first cycle only, X's own port reset free and shared after it
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // The flip condition holds at a free cycle, and the mode goes live at a later one and
  // stays live
  reg quiet_reg;
  reg live_reg;
  wire quiet = quiet_reg || enter;

  always @(posedge clk) begin
    if (!started_reg) begin
      quiet_reg <= 1'b0;
      live_reg  <= 1'b0;
    end else begin
      quiet_reg <= quiet;
      live_reg  <= live_reg || (go_live && quiet);
    end
  end

  always @* begin
    if (enter && !quiet_reg) begin
      assume (g_copy[0].posted_idle);
      // The flip also waits for the queue toward X to be empty, and the builder marks only
      // a queued head write as started
      assume (!g_copy[0].u_builder.head_first_started_reg &&
              !g_copy[0].u_builder.head_last_started_reg);
    end
    if (quiet) begin
      assume (!cmd_posted);
    end
    if (!live_reg) begin
      assume (flush_a == flush_b && pay_rd_data_a == pay_rd_data_b &&
              cmd_src_dw_a == cmd_src_dw_b);
    end
  end

  // Two copies
  wire [                                 1:0] flush = {flush_b, flush_a};
  wire [                 `IPN_DATA_W-1:0] pay_rd_data[0:1];
  wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw [0:1];

  assign pay_rd_data[0] = pay_rd_data_a;
  assign pay_rd_data[1] = pay_rd_data_b;
  assign cmd_src_dw[0]  = cmd_src_dw_a;
  assign cmd_src_dw[1]  = cmd_src_dw_b;

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      wire [        `IPN_DATA_W-1:0] tx_data;
      wire                           tx_valid;
      wire                           tx_sop;
      wire                           tx_eop;
      wire [          `IPN_BV_W-1:0] tx_byte_valid;
      wire                           tx_poison;
      wire                           cmd_ready;
      wire                           idle;
      wire                           posted_idle;
      wire                           refund_valid;
      wire [                    1:0] refund_ph;
      wire [`IPN_RCPL_DATA_CRED_W:0] refund_pd;
      wire                           head_retire;
      wire                           head_discard;
      wire                           head_started;
      wire                           bme_discard;
      wire                           cbuf_rd_en;
      wire [    `IPN_CBUF_ROW_W-1:0] cbuf_rd_row;
      wire                           rcpl_sent;

      ipn_tx_builder u_builder (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush[copy]),
          .cmd_valid       (cmd_valid),
          .cmd_ready       (cmd_ready),
          .cmd_posted      (cmd_posted),
          .cmd_header      (cmd_header),
          .cmd_header_4dw  (cmd_header_4dw),
          .cmd_length      (cmd_length),
          .cmd_src_dw      (cmd_src_dw[copy]),
          .cmd_data        (cmd_data),
          .cmd_last_piece  (cmd_last_piece),
          .cmd_data_credits(cmd_data_credits),
          .cmd_return      (cmd_return),
          .cmd_poison      (cmd_poison),
          .cmd_cbuf_row    (cmd_cbuf_row),
          .cmd_cbuf_dw     (cmd_cbuf_dw),
          .discard_req     (discard_req),
          .idle            (idle),
          .posted_idle     (posted_idle),
          .refund_valid    (refund_valid),
          .refund_ph       (refund_ph),
          .refund_pd       (refund_pd),
          .pay_rd_en       (),
          .pay_rd_row      (),
          .pay_rd_data     (pay_rd_data[copy]),
          .head_retire     (head_retire),
          .head_discard    (head_discard),
          .head_started    (head_started),
          .bme_discard     (bme_discard),
          .cbuf_rd_en      (cbuf_rd_en),
          .cbuf_rd_row     (cbuf_rd_row),
          .cbuf_rd_data    (cbuf_rd_data),
          .rcpl_sent       (rcpl_sent),
          .m_tx_data       (tx_data),
          .m_tx_valid      (tx_valid),
          .m_tx_ready      (m_tx_ready),
          .m_tx_sop        (tx_sop),
          .m_tx_eop        (tx_eop),
          .m_tx_byte_valid (tx_byte_valid),
          .m_tx_poison     (tx_poison)
      );
    end
  endgenerate

`define IPN_SAME(name) (g_copy[0].name == g_copy[1].name)
`define IPN_FIRST(name) g_copy[0].u_builder.name

  // State of the two copies
  wire slots_valid_equal = `IPN_SAME(u_builder.slot0_valid_reg) &&
      `IPN_SAME(u_builder.slot1_valid_reg) && `IPN_SAME(u_builder.slot0_fetched_reg) &&
      `IPN_SAME(u_builder.slot1_fetched_reg) && `IPN_SAME(u_builder.slot0_started_reg) &&
      `IPN_SAME(u_builder.slot0_poison_reg) && `IPN_SAME(u_builder.slot0_retired_reg) &&
      `IPN_SAME(u_builder.slot0_sent_reg);
  wire slots_equal = `IPN_SAME(u_builder.slot0_reg[FieldFirstRow-1:0]) &&
      `IPN_SAME(u_builder.slot0_reg[FieldShift-1:FieldRows]) &&
      `IPN_SAME(u_builder.slot0_reg[SlotWidth-1:FieldCredits]) &&
      `IPN_SAME(u_builder.slot1_reg[FieldFirstRow-1:0]) &&
      `IPN_SAME(u_builder.slot1_reg[FieldShift-1:FieldRows]) &&
      `IPN_SAME(u_builder.slot1_reg[SlotWidth-1:FieldCredits]);
  wire whole_slots_equal = `IPN_SAME(u_builder.slot0_reg) && `IPN_SAME(u_builder.slot1_reg);
  wire buffer_slots_equal = (!`IPN_FIRST(slot0_reg[FieldCbuf]) ||
      `IPN_SAME(u_builder.slot0_reg)) &&
      (!`IPN_FIRST(slot1_reg[FieldCbuf]) || `IPN_SAME(u_builder.slot1_reg));
  wire cbuf_equal = `IPN_SAME(u_builder.cbuf_count_reg) && `IPN_SAME(u_builder.cbuf_wr_ptr_reg) &&
      `IPN_SAME(u_builder.cbuf_rd_ptr_reg) && `IPN_SAME(u_builder.cbuf_inflight_reg) &&
      `IPN_SAME(u_builder.cbuf_fifo_reg[0]) && `IPN_SAME(u_builder.cbuf_fifo_reg[1]) &&
      `IPN_SAME(u_builder.cbuf_fifo_reg[2]) && `IPN_SAME(u_builder.cbuf_fifo_reg[3]);
  wire beat_equal = `IPN_SAME(u_builder.beat_reg) && `IPN_SAME(u_builder.preloaded_reg) &&
      `IPN_SAME(u_builder.prev_row_reg) && `IPN_SAME(u_builder.rcpl_sent_reg);
  wire out_equal = `IPN_SAME(u_builder.out_valid_reg) && `IPN_SAME(u_builder.out_data_reg) &&
      `IPN_SAME(u_builder.out_sop_reg) && `IPN_SAME(u_builder.out_eop_reg) &&
      `IPN_SAME(u_builder.out_byte_valid_reg) && `IPN_SAME(u_builder.out_poison_reg) &&
      `IPN_SAME(u_builder.out_posted_reg);
  wire rows_equal = `IPN_SAME(u_builder.row_count_reg) && `IPN_SAME(u_builder.row_wr_ptr_reg) &&
      `IPN_SAME(u_builder.row_rd_ptr_reg) && `IPN_SAME(u_builder.row_inflight_reg);
  wire row_data_equal = `IPN_SAME(u_builder.row_fifo_reg[0]) &&
      `IPN_SAME(u_builder.row_fifo_reg[1]) && `IPN_SAME(u_builder.row_fifo_reg[2]) &&
      `IPN_SAME(u_builder.row_fifo_reg[3]);
  wire marks_equal = `IPN_SAME(u_builder.head_first_started_reg) &&
      `IPN_SAME(u_builder.head_last_started_reg);
  wire no_marks = !`IPN_FIRST(head_first_started_reg) && !`IPN_FIRST(head_last_started_reg);
  wire all_equal = slots_valid_equal && slots_equal && whole_slots_equal && cbuf_equal &&
      beat_equal && out_equal && rows_equal && row_data_equal && marks_equal;

  // No posted piece is held or waits at the output, and no posted row is on its way, so
  // the posted row FIFO is never read into a beat
  wire no_posted = !`IPN_FIRST(slot0_reg[FieldPosted]) &&
      !(`IPN_FIRST(slot1_valid_reg) && `IPN_FIRST(slot1_reg[FieldPosted])) &&
      !(`IPN_FIRST(out_valid_reg) && `IPN_FIRST(out_posted_reg)) &&
      !`IPN_FIRST(row_inflight_reg) && !g_copy[1].u_builder.row_inflight_reg;

  // Both runs share their history up to the flip
  always @* begin
    if (!started_reg) begin
      assume (all_equal && !quiet_reg && !live_reg);
    end
  end

  // The equalities are asserted in every cycle, the first one included, so that the
  // solver may substitute one copy's registers for the other's
  always @(posedge clk) begin
    if (INVARIANTS != 0) begin
      assert (slots_valid_equal);
      assert (slots_equal);
      assert (cbuf_equal);
      assert (beat_equal);
      assert (out_equal);
      assert (row_data_equal);
      assert (!live_reg || quiet_reg);
      assert (!quiet_reg || no_posted);
      assert (!quiet_reg || no_marks);
      assert (marks_equal);
      assert (buffer_slots_equal);
      assert (live_reg || (whole_slots_equal && rows_equal));
    end
  end

  always @(posedge clk) begin
    if (started_reg && live_reg) begin
      a_tx_isolated : assert (`IPN_SAME(tx_valid) && `IPN_SAME(tx_data) && `IPN_SAME(tx_sop) &&
                              `IPN_SAME(tx_eop) && `IPN_SAME(tx_byte_valid) &&
                              `IPN_SAME(tx_poison));
      a_arbiter_isolated : assert (`IPN_SAME(cmd_ready) && `IPN_SAME(idle) &&
                                   `IPN_SAME(posted_idle) && `IPN_SAME(refund_valid) &&
                                   `IPN_SAME(refund_ph) && `IPN_SAME(refund_pd) &&
                                   `IPN_SAME(head_retire) && `IPN_SAME(head_discard) &&
                                   `IPN_SAME(head_started) && `IPN_SAME(bme_discard));
      a_buffer_isolated : assert (`IPN_SAME(cbuf_rd_en) && `IPN_SAME(cbuf_rd_row) &&
                                  `IPN_SAME(rcpl_sent));
    end
  end

`undef IPN_SAME
`undef IPN_FIRST

endmodule
