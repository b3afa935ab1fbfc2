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

  wire posted_idle_a;
  wire posted_idle_b;

  always @* begin
    if (enter && !quiet_reg) begin
      assume (posted_idle_a);
    end
    if (quiet) begin
      assume (!cmd_posted);
    end
    if (!live_reg) begin
      assume (flush_a == flush_b && pay_rd_data_a == pay_rd_data_b &&
              cmd_src_dw_a == cmd_src_dw_b);
    end
  end

  // State of the two copies
  wire slots_valid_equal = (a.slot0_valid_reg == b.slot0_valid_reg) &&
      (a.slot1_valid_reg == b.slot1_valid_reg) && (a.slot0_fetched_reg == b.slot0_fetched_reg) &&
      (a.slot1_fetched_reg == b.slot1_fetched_reg) &&
      (a.slot0_started_reg == b.slot0_started_reg) && (a.slot0_poison_reg == b.slot0_poison_reg) &&
      (a.slot0_retired_reg == b.slot0_retired_reg) && (a.slot0_sent_reg == b.slot0_sent_reg);
  wire slots_equal = (a.slot0_reg[FieldFirstRow-1:0] == b.slot0_reg[FieldFirstRow-1:0]) &&
      (a.slot0_reg[FieldShift-1:FieldRows] == b.slot0_reg[FieldShift-1:FieldRows]) &&
      (a.slot0_reg[SlotWidth-1:FieldCredits] == b.slot0_reg[SlotWidth-1:FieldCredits]) &&
      (a.slot1_reg[FieldFirstRow-1:0] == b.slot1_reg[FieldFirstRow-1:0]) &&
      (a.slot1_reg[FieldShift-1:FieldRows] == b.slot1_reg[FieldShift-1:FieldRows]) &&
      (a.slot1_reg[SlotWidth-1:FieldCredits] == b.slot1_reg[SlotWidth-1:FieldCredits]);
  wire whole_slots_equal = (a.slot0_reg == b.slot0_reg) && (a.slot1_reg == b.slot1_reg);
  wire buffer_slots_equal = (!a.slot0_reg[FieldCbuf] || (a.slot0_reg == b.slot0_reg)) &&
      (!a.slot1_reg[FieldCbuf] || (a.slot1_reg == b.slot1_reg));
  wire cbuf_equal = (a.cbuf_count_reg == b.cbuf_count_reg) &&
      (a.cbuf_wr_ptr_reg == b.cbuf_wr_ptr_reg) && (a.cbuf_rd_ptr_reg == b.cbuf_rd_ptr_reg) &&
      (a.cbuf_inflight_reg == b.cbuf_inflight_reg) &&
      (a.cbuf_fifo_reg[0] == b.cbuf_fifo_reg[0]) && (a.cbuf_fifo_reg[1] == b.cbuf_fifo_reg[1]) &&
      (a.cbuf_fifo_reg[2] == b.cbuf_fifo_reg[2]) && (a.cbuf_fifo_reg[3] == b.cbuf_fifo_reg[3]);
  wire beat_equal = (a.beat_reg == b.beat_reg) && (a.preloaded_reg == b.preloaded_reg) &&
      (a.prev_row_reg == b.prev_row_reg) && (a.rcpl_sent_reg == b.rcpl_sent_reg);
  wire out_equal = (a.out_valid_reg == b.out_valid_reg) && (a.out_data_reg == b.out_data_reg) &&
      (a.out_sop_reg == b.out_sop_reg) && (a.out_eop_reg == b.out_eop_reg) &&
      (a.out_byte_valid_reg == b.out_byte_valid_reg) &&
      (a.out_poison_reg == b.out_poison_reg) && (a.out_posted_reg == b.out_posted_reg);
  wire rows_equal = (a.row_count_reg == b.row_count_reg) &&
      (a.row_wr_ptr_reg == b.row_wr_ptr_reg) && (a.row_rd_ptr_reg == b.row_rd_ptr_reg) &&
      (a.row_inflight_reg == b.row_inflight_reg);
  wire row_data_equal = (a.row_fifo_reg[0] == b.row_fifo_reg[0]) &&
      (a.row_fifo_reg[1] == b.row_fifo_reg[1]) && (a.row_fifo_reg[2] == b.row_fifo_reg[2]) &&
      (a.row_fifo_reg[3] == b.row_fifo_reg[3]);
  wire all_equal = slots_valid_equal && slots_equal && whole_slots_equal && cbuf_equal &&
      beat_equal && out_equal && rows_equal && row_data_equal;

  // No posted piece is held or waits at the output, so the posted row FIFO is never read
  wire no_posted = !a.slot0_reg[FieldPosted] &&
      !(a.slot1_valid_reg && a.slot1_reg[FieldPosted]) &&
      !(a.out_valid_reg && a.out_posted_reg);

  // Both runs share their history up to the flip
  always @* begin
    if (!started_reg) begin
      assume (all_equal && !quiet_reg && !live_reg);
    end
  end

  wire [     `IPN_DATA_W-1:0] tx_data_a;
  wire                        tx_valid_a;
  wire                        tx_sop_a;
  wire                        tx_eop_a;
  wire [       `IPN_BV_W-1:0] tx_byte_valid_a;
  wire                        tx_poison_a;
  wire                        cmd_ready_a;
  wire                        idle_a;
  wire                        refund_valid_a;
  wire [                 1:0] refund_ph_a;
  wire [`IPN_RCPL_DATA_CRED_W:0] refund_pd_a;
  wire                        head_retire_a;
  wire                        head_discard_a;
  wire                        bme_discard_a;
  wire                        cbuf_rd_en_a;
  wire [ `IPN_CBUF_ROW_W-1:0] cbuf_rd_row_a;
  wire                        rcpl_sent_a;
  wire [     `IPN_DATA_W-1:0] tx_data_b;
  wire                        tx_valid_b;
  wire                        tx_sop_b;
  wire                        tx_eop_b;
  wire [       `IPN_BV_W-1:0] tx_byte_valid_b;
  wire                        tx_poison_b;
  wire                        cmd_ready_b;
  wire                        idle_b;
  wire                        refund_valid_b;
  wire [                 1:0] refund_ph_b;
  wire [`IPN_RCPL_DATA_CRED_W:0] refund_pd_b;
  wire                        head_retire_b;
  wire                        head_discard_b;
  wire                        bme_discard_b;
  wire                        cbuf_rd_en_b;
  wire [ `IPN_CBUF_ROW_W-1:0] cbuf_rd_row_b;
  wire                        rcpl_sent_b;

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
      assert (!quiet_reg || (no_posted && !a.row_inflight_reg && !b.row_inflight_reg));
      assert (buffer_slots_equal);
      assert (live_reg || (whole_slots_equal && rows_equal));
    end
  end

  always @(posedge clk) begin
    if (started_reg) begin
      if (live_reg) begin
        a_tx_isolated : assert ((tx_valid_a == tx_valid_b) && (tx_data_a == tx_data_b) &&
                                (tx_sop_a == tx_sop_b) && (tx_eop_a == tx_eop_b) &&
                                (tx_byte_valid_a == tx_byte_valid_b) &&
                                (tx_poison_a == tx_poison_b));
        a_arbiter_isolated : assert ((cmd_ready_a == cmd_ready_b) && (idle_a == idle_b) &&
                                     (posted_idle_a == posted_idle_b) &&
                                     (refund_valid_a == refund_valid_b) &&
                                     (refund_ph_a == refund_ph_b) &&
                                     (refund_pd_a == refund_pd_b) &&
                                     (head_retire_a == head_retire_b) &&
                                     (head_discard_a == head_discard_b) &&
                                     (bme_discard_a == bme_discard_b));
        a_buffer_isolated : assert ((cbuf_rd_en_a == cbuf_rd_en_b) &&
                                    (cbuf_rd_row_a == cbuf_rd_row_b) &&
                                    (rcpl_sent_a == rcpl_sent_b));
      end
    end
  end

  ipn_tx_builder a (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush_a),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready_a),
      .cmd_posted      (cmd_posted),
      .cmd_header      (cmd_header),
      .cmd_header_4dw  (cmd_header_4dw),
      .cmd_length      (cmd_length),
      .cmd_src_dw      (cmd_src_dw_a),
      .cmd_data        (cmd_data),
      .cmd_last_piece  (cmd_last_piece),
      .cmd_data_credits(cmd_data_credits),
      .cmd_return      (cmd_return),
      .cmd_poison      (cmd_poison),
      .cmd_cbuf_row    (cmd_cbuf_row),
      .cmd_cbuf_dw     (cmd_cbuf_dw),
      .discard_req     (discard_req),
      .idle            (idle_a),
      .posted_idle     (posted_idle_a),
      .refund_valid    (refund_valid_a),
      .refund_ph       (refund_ph_a),
      .refund_pd       (refund_pd_a),
      .pay_rd_en       (),
      .pay_rd_row      (),
      .pay_rd_data     (pay_rd_data_a),
      .head_retire     (head_retire_a),
      .head_discard    (head_discard_a),
      .bme_discard     (bme_discard_a),
      .cbuf_rd_en      (cbuf_rd_en_a),
      .cbuf_rd_row     (cbuf_rd_row_a),
      .cbuf_rd_data    (cbuf_rd_data),
      .rcpl_sent       (rcpl_sent_a),
      .m_tx_data       (tx_data_a),
      .m_tx_valid      (tx_valid_a),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (tx_sop_a),
      .m_tx_eop        (tx_eop_a),
      .m_tx_byte_valid (tx_byte_valid_a),
      .m_tx_poison     (tx_poison_a)
  );

  ipn_tx_builder b (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush_b),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready_b),
      .cmd_posted      (cmd_posted),
      .cmd_header      (cmd_header),
      .cmd_header_4dw  (cmd_header_4dw),
      .cmd_length      (cmd_length),
      .cmd_src_dw      (cmd_src_dw_b),
      .cmd_data        (cmd_data),
      .cmd_last_piece  (cmd_last_piece),
      .cmd_data_credits(cmd_data_credits),
      .cmd_return      (cmd_return),
      .cmd_poison      (cmd_poison),
      .cmd_cbuf_row    (cmd_cbuf_row),
      .cmd_cbuf_dw     (cmd_cbuf_dw),
      .discard_req     (discard_req),
      .idle            (idle_b),
      .posted_idle     (posted_idle_b),
      .refund_valid    (refund_valid_b),
      .refund_ph       (refund_ph_b),
      .refund_pd       (refund_pd_b),
      .pay_rd_en       (),
      .pay_rd_row      (),
      .pay_rd_data     (pay_rd_data_b),
      .head_retire     (head_retire_b),
      .head_discard    (head_discard_b),
      .bme_discard     (bme_discard_b),
      .cbuf_rd_en      (cbuf_rd_en_b),
      .cbuf_rd_row     (cbuf_rd_row_b),
      .cbuf_rd_data    (cbuf_rd_data),
      .rcpl_sent       (rcpl_sent_b),
      .m_tx_data       (tx_data_b),
      .m_tx_valid      (tx_valid_b),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (tx_sop_b),
      .m_tx_eop        (tx_eop_b),
      .m_tx_byte_valid (tx_byte_valid_b),
      .m_tx_poison     (tx_poison_b)
  );

endmodule
