// Read path of the receiver's reads on two copies: in one-way mode the events and pieces
// toward the sender depend on nothing from the receiver's side

`include "ipn_defs.vh"

module ipn_read_iso_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire quiet_in,
    input wire live_in,

    // Completer side (the sender X), shared by both copies
    input wire                     cpl_port_rst_n,
    input wire [  `IPN_MRRS_W-1:0] cpl_cfg_mrrs,
    input wire                     cpl_cfg_bus_master_en,
    input wire [   `IPN_BUS_W-1:0] cpl_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cpl_cfg_device,
    input wire [    `IPN_US_W-1:0] time_us,
    input wire [    `IPN_US_W-1:0] cpl_timeout_us,
    input wire                     cpl_beat_valid,
    input wire                     cpl_beat_sop,
    input wire                     cpl_beat_eop,
    input wire [  `IPN_DATA_W-1:0] cpl_beat_data,
    input wire [    `IPN_BV_W-1:0] cpl_beat_byte_valid,
    input wire                     cpl_valid,
    input wire [   `IPN_HDR_W-1:0] cpl_header,
    input wire                     cpl_poisoned,
    input wire                     cpl_malformed,
    input wire                     np_push_valid,

    // Requester side (the receiver Y), the stamps and ready that the receiver's traffic
    // moves, and the tick, which the path does not read, each copy its own once the mode is
    // live
    input wire                       req_port_rst_n_a,
    input wire                       containment_a,
    input wire                       us_tick_a,
    input wire [     `IPN_SEQ_W-1:0] fwd_retire_count_a,
    input wire [     `IPN_SEQ_W-1:0] fwd_arrival_count_a,
    input wire [     `IPN_SEQ_W-1:0] ret_retire_count_a,
    input wire [     `IPN_SEQ_W-1:0] ret_arrival_count_a,
    input wire [     `IPN_MPS_W-1:0] req_cfg_mps_a,
    input wire                       piece_ready_a,
    input wire [     `IPN_SEQ_W-1:0] cpl_stamp_a,
    input wire                       rcpl_ready_a,
    input wire                       rcpl_sent_a,
    input wire                       cbuf_rd_en_a,
    input wire [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row_a,
    input wire [    `IPN_ADDR_W-1:0] np_push_addr_a,
    input wire [     `IPN_LEN_W-1:0] np_push_length_a,
    input wire [      `IPN_BE_W-1:0] np_push_first_be_a,
    input wire [      `IPN_BE_W-1:0] np_push_last_be_a,
    input wire [     `IPN_RID_W-1:0] np_push_requester_id_a,
    input wire [     `IPN_TAG_W-1:0] np_push_tag_a,
    input wire [      `IPN_TC_W-1:0] np_push_tc_a,
    input wire [    `IPN_ATTR_W-1:0] np_push_attr_a,
    input wire [     `IPN_SEQ_W-1:0] np_push_stamp_a,
    input wire                       np_push_window_a,
    input wire                       np_push_epoch_a,

    input wire                       req_port_rst_n_b,
    input wire                       containment_b,
    input wire                       us_tick_b,
    input wire [     `IPN_SEQ_W-1:0] fwd_retire_count_b,
    input wire [     `IPN_SEQ_W-1:0] fwd_arrival_count_b,
    input wire [     `IPN_SEQ_W-1:0] ret_retire_count_b,
    input wire [     `IPN_SEQ_W-1:0] ret_arrival_count_b,
    input wire [     `IPN_MPS_W-1:0] req_cfg_mps_b,
    input wire                       piece_ready_b,
    input wire [     `IPN_SEQ_W-1:0] cpl_stamp_b,
    input wire                       rcpl_ready_b,
    input wire                       rcpl_sent_b,
    input wire                       cbuf_rd_en_b,
    input wire [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row_b,
    input wire [    `IPN_ADDR_W-1:0] np_push_addr_b,
    input wire [     `IPN_LEN_W-1:0] np_push_length_b,
    input wire [      `IPN_BE_W-1:0] np_push_first_be_b,
    input wire [      `IPN_BE_W-1:0] np_push_last_be_b,
    input wire [     `IPN_RID_W-1:0] np_push_requester_id_b,
    input wire [     `IPN_TAG_W-1:0] np_push_tag_b,
    input wire [      `IPN_TC_W-1:0] np_push_tc_b,
    input wire [    `IPN_ATTR_W-1:0] np_push_attr_b,
    input wire [     `IPN_SEQ_W-1:0] np_push_stamp_b,
    input wire                       np_push_window_b,
    input wire                       np_push_epoch_b
);

  localparam integer CtxDepth = 8;
  localparam integer Records = 8;
  localparam integer RecordW = 3 * 32 + 2 + `IPN_SEQ_W;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire cpl_rst_n = rst_n & cpl_port_rst_n;
  wire req_rst_n_a = rst_n & req_port_rst_n_a;
  wire req_rst_n_b = rst_n & req_port_rst_n_b;

  // The quiet window starts at a cycle at which both copies report empty, with no read pushed
  // from the cycle before it on. The mode goes live later and stays live.
  reg  quiet_reg;
  reg  quiet_first_reg;
  reg  live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg       <= 1'b0;
      quiet_first_reg <= 1'b0;
      live_reg        <= 1'b0;
    end else begin
      quiet_reg       <= quiet_reg | quiet_in;
      quiet_first_reg <= quiet_in & ~quiet_reg;
      live_reg        <= live_reg | (live_in & quiet_reg);
    end
  end

  wire empty_a;
  wire empty_b;

  always @* begin
    if (quiet_in || quiet_reg) assume (!np_push_valid);
    if (quiet_first_reg) assume (empty_a && empty_b);
    if (!live_reg) begin
      assume (req_port_rst_n_a == req_port_rst_n_b && containment_a == containment_b &&
              us_tick_a == us_tick_b &&
              fwd_retire_count_a == fwd_retire_count_b &&
              fwd_arrival_count_a == fwd_arrival_count_b &&
              ret_retire_count_a == ret_retire_count_b &&
              ret_arrival_count_a == ret_arrival_count_b && req_cfg_mps_a == req_cfg_mps_b &&
              piece_ready_a == piece_ready_b && cpl_stamp_a == cpl_stamp_b &&
              rcpl_ready_a == rcpl_ready_b && rcpl_sent_a == rcpl_sent_b &&
              cbuf_rd_en_a == cbuf_rd_en_b && cbuf_rd_row_a == cbuf_rd_row_b);
      assume (np_push_addr_a == np_push_addr_b && np_push_length_a == np_push_length_b &&
              np_push_first_be_a == np_push_first_be_b &&
              np_push_last_be_a == np_push_last_be_b &&
              np_push_requester_id_a == np_push_requester_id_b &&
              np_push_tag_a == np_push_tag_b && np_push_tc_a == np_push_tc_b &&
              np_push_attr_a == np_push_attr_b && np_push_stamp_a == np_push_stamp_b &&
              np_push_window_a == np_push_window_b && np_push_epoch_a == np_push_epoch_b);
    end
  end

  // Outputs toward the sender
  wire                       piece_valid_a;
  wire [    `IPN_ADDR_W-1:0] piece_addr_a;
  wire [     `IPN_LEN_W-1:0] piece_length_a;
  wire [      `IPN_BE_W-1:0] piece_first_be_a;
  wire [      `IPN_BE_W-1:0] piece_last_be_a;
  wire [     `IPN_TAG_W-1:0] piece_tag_a;
  wire [      `IPN_TC_W-1:0] piece_tc_a;
  wire [    `IPN_ATTR_W-1:0] piece_attr_a;
  wire                       ev_cpl_valid_a;
  wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type_a;
  wire [  `IPN_REASON_W-1:0] ev_cpl_reason_a;
  wire [     `IPN_HDR_W-1:0] ev_cpl_header_a;
  wire                       ev_cpl_epoch_a;
  wire                       ev_timeout_valid_a;
  wire [     `IPN_HDR_W-1:0] ev_timeout_header_a;
  wire                       ev_timeout_epoch_a;
  wire                       piece_valid_b;
  wire [    `IPN_ADDR_W-1:0] piece_addr_b;
  wire [     `IPN_LEN_W-1:0] piece_length_b;
  wire [      `IPN_BE_W-1:0] piece_first_be_b;
  wire [      `IPN_BE_W-1:0] piece_last_be_b;
  wire [     `IPN_TAG_W-1:0] piece_tag_b;
  wire [      `IPN_TC_W-1:0] piece_tc_b;
  wire [    `IPN_ATTR_W-1:0] piece_attr_b;
  wire                       ev_cpl_valid_b;
  wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type_b;
  wire [  `IPN_REASON_W-1:0] ev_cpl_reason_b;
  wire [     `IPN_HDR_W-1:0] ev_cpl_header_b;
  wire                       ev_cpl_epoch_b;
  wire                       ev_timeout_valid_b;
  wire [     `IPN_HDR_W-1:0] ev_timeout_header_b;
  wire                       ev_timeout_epoch_b;

  ipn_read_path_quiet #(
      .INVARIANTS(INVARIANTS),
      .GIVEN     (1)
  ) u_a (
      .quiet                (quiet_reg),
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_rst_n            (req_rst_n_a),
      .cpl_rst_n            (cpl_rst_n),
      .np_push_valid        (np_push_valid),
      .np_push_addr         (np_push_addr_a),
      .np_push_length       (np_push_length_a),
      .np_push_first_be     (np_push_first_be_a),
      .np_push_last_be      (np_push_last_be_a),
      .np_push_requester_id (np_push_requester_id_a),
      .np_push_tag          (np_push_tag_a),
      .np_push_tc           (np_push_tc_a),
      .np_push_attr         (np_push_attr_a),
      .np_push_stamp        (np_push_stamp_a),
      .np_push_window       (np_push_window_a),
      .np_push_epoch        (np_push_epoch_a),
      .np_release_valid     (),
      .fwd_retire_count     (fwd_retire_count_a),
      .fwd_arrival_count    (fwd_arrival_count_a),
      .ret_retire_count     (ret_retire_count_a),
      .ret_arrival_count    (ret_arrival_count_a),
      .cpl_cfg_mrrs         (cpl_cfg_mrrs),
      .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
      .cpl_cfg_bus          (cpl_cfg_bus),
      .cpl_cfg_device       (cpl_cfg_device),
      .req_cfg_mps          (req_cfg_mps_a),
      .containment          (containment_a),
      .us_tick              (us_tick_a),
      .time_us              (time_us),
      .cpl_timeout_us       (cpl_timeout_us),
      .piece_valid          (piece_valid_a),
      .piece_ready          (piece_ready_a),
      .piece_addr           (piece_addr_a),
      .piece_length         (piece_length_a),
      .piece_first_be       (piece_first_be_a),
      .piece_last_be        (piece_last_be_a),
      .piece_tag            (piece_tag_a),
      .piece_tc             (piece_tc_a),
      .piece_attr           (piece_attr_a),
      .cpl_beat_valid       (cpl_beat_valid),
      .cpl_beat_sop         (cpl_beat_sop),
      .cpl_beat_eop         (cpl_beat_eop),
      .cpl_beat_data        (cpl_beat_data),
      .cpl_beat_byte_valid  (cpl_beat_byte_valid),
      .cpl_valid            (cpl_valid),
      .cpl_header           (cpl_header),
      .cpl_poisoned         (cpl_poisoned),
      .cpl_malformed        (cpl_malformed),
      .cpl_stamp            (cpl_stamp_a),
      .rcpl_valid           (),
      .rcpl_ready           (rcpl_ready_a),
      .rcpl_status          (),
      .rcpl_byte_count      (),
      .rcpl_lower_addr      (),
      .rcpl_requester_id    (),
      .rcpl_tag             (),
      .rcpl_tc              (),
      .rcpl_attr            (),
      .rcpl_length          (),
      .rcpl_row             (),
      .rcpl_dw              (),
      .rcpl_poison          (),
      .rcpl_data_credits    (),
      .rcpl_sent            (rcpl_sent_a),
      .cbuf_rd_en           (cbuf_rd_en_a),
      .cbuf_rd_row          (cbuf_rd_row_a),
      .cbuf_rd_data         (),
      .ev_cpl_valid         (ev_cpl_valid_a),
      .ev_cpl_err_type      (ev_cpl_err_type_a),
      .ev_cpl_reason        (ev_cpl_reason_a),
      .ev_cpl_header        (ev_cpl_header_a),
      .ev_cpl_epoch         (ev_cpl_epoch_a),
      .ev_timeout_valid     (ev_timeout_valid_a),
      .ev_timeout_header    (ev_timeout_header_a),
      .ev_timeout_epoch     (ev_timeout_epoch_a),
      .ev_abort_valid       (),
      .ev_abort_header      (),
      .ev_abort_epoch       (),
      .win_busy             (),
      .empty                (empty_a)
  );

  ipn_read_path_quiet #(
      .INVARIANTS(INVARIANTS),
      .GIVEN     (1)
  ) u_b (
      .quiet                (quiet_reg),
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_rst_n            (req_rst_n_b),
      .cpl_rst_n            (cpl_rst_n),
      .np_push_valid        (np_push_valid),
      .np_push_addr         (np_push_addr_b),
      .np_push_length       (np_push_length_b),
      .np_push_first_be     (np_push_first_be_b),
      .np_push_last_be      (np_push_last_be_b),
      .np_push_requester_id (np_push_requester_id_b),
      .np_push_tag          (np_push_tag_b),
      .np_push_tc           (np_push_tc_b),
      .np_push_attr         (np_push_attr_b),
      .np_push_stamp        (np_push_stamp_b),
      .np_push_window       (np_push_window_b),
      .np_push_epoch        (np_push_epoch_b),
      .np_release_valid     (),
      .fwd_retire_count     (fwd_retire_count_b),
      .fwd_arrival_count    (fwd_arrival_count_b),
      .ret_retire_count     (ret_retire_count_b),
      .ret_arrival_count    (ret_arrival_count_b),
      .cpl_cfg_mrrs         (cpl_cfg_mrrs),
      .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
      .cpl_cfg_bus          (cpl_cfg_bus),
      .cpl_cfg_device       (cpl_cfg_device),
      .req_cfg_mps          (req_cfg_mps_b),
      .containment          (containment_b),
      .us_tick              (us_tick_b),
      .time_us              (time_us),
      .cpl_timeout_us       (cpl_timeout_us),
      .piece_valid          (piece_valid_b),
      .piece_ready          (piece_ready_b),
      .piece_addr           (piece_addr_b),
      .piece_length         (piece_length_b),
      .piece_first_be       (piece_first_be_b),
      .piece_last_be        (piece_last_be_b),
      .piece_tag            (piece_tag_b),
      .piece_tc             (piece_tc_b),
      .piece_attr           (piece_attr_b),
      .cpl_beat_valid       (cpl_beat_valid),
      .cpl_beat_sop         (cpl_beat_sop),
      .cpl_beat_eop         (cpl_beat_eop),
      .cpl_beat_data        (cpl_beat_data),
      .cpl_beat_byte_valid  (cpl_beat_byte_valid),
      .cpl_valid            (cpl_valid),
      .cpl_header           (cpl_header),
      .cpl_poisoned         (cpl_poisoned),
      .cpl_malformed        (cpl_malformed),
      .cpl_stamp            (cpl_stamp_b),
      .rcpl_valid           (),
      .rcpl_ready           (rcpl_ready_b),
      .rcpl_status          (),
      .rcpl_byte_count      (),
      .rcpl_lower_addr      (),
      .rcpl_requester_id    (),
      .rcpl_tag             (),
      .rcpl_tc              (),
      .rcpl_attr            (),
      .rcpl_length          (),
      .rcpl_row             (),
      .rcpl_dw              (),
      .rcpl_poison          (),
      .rcpl_data_credits    (),
      .rcpl_sent            (rcpl_sent_b),
      .cbuf_rd_en           (cbuf_rd_en_b),
      .cbuf_rd_row          (cbuf_rd_row_b),
      .cbuf_rd_data         (),
      .ev_cpl_valid         (ev_cpl_valid_b),
      .ev_cpl_err_type      (ev_cpl_err_type_b),
      .ev_cpl_reason        (ev_cpl_reason_b),
      .ev_cpl_header        (ev_cpl_header_b),
      .ev_cpl_epoch         (ev_cpl_epoch_b),
      .ev_timeout_valid     (ev_timeout_valid_b),
      .ev_timeout_header    (ev_timeout_header_b),
      .ev_timeout_epoch     (ev_timeout_epoch_b),
      .ev_abort_valid       (),
      .ev_abort_header      (),
      .ev_abort_epoch       (),
      .win_busy             (),
      .empty                (empty_b)
  );

  // Helper invariant: the intake's context list and record queue move with the completer
  // port alone, so their control state and the records' headers and malformed flags are
  // equal in both copies
  wire [2:0] head_a = u_a.dut.u_tracker.u_intake.ctx_head_reg;
  reg records_equal;
  integer r;

  always @* begin
    records_equal = 1'b1;
    for (r = 0; r < Records; r = r + 1) begin
      if ((u_a.dut.u_tracker.u_intake.u_records.fifo_reg[r][RecordW-1:`IPN_SEQ_W+2] !=
           u_b.dut.u_tracker.u_intake.u_records.fifo_reg[r][RecordW-1:`IPN_SEQ_W+2]) ||
          (u_a.dut.u_tracker.u_intake.u_records.fifo_reg[r][0] !=
           u_b.dut.u_tracker.u_intake.u_records.fifo_reg[r][0])) begin
        records_equal = 1'b0;
      end
    end
  end

  wire intake_equal =
      (u_a.dut.u_tracker.u_intake.u_check.s1_valid_reg ==
       u_b.dut.u_tracker.u_intake.u_check.s1_valid_reg) &&
      (u_a.dut.u_tracker.u_intake.u_check.s1_sop_reg ==
       u_b.dut.u_tracker.u_intake.u_check.s1_sop_reg) &&
      (u_a.dut.u_tracker.u_intake.u_check.s1_eop_reg ==
       u_b.dut.u_tracker.u_intake.u_check.s1_eop_reg) &&
      (u_a.dut.u_tracker.u_intake.u_check.s2_valid_reg ==
       u_b.dut.u_tracker.u_intake.u_check.s2_valid_reg) &&
      (u_a.dut.u_tracker.u_intake.u_check.s2_sop_reg ==
       u_b.dut.u_tracker.u_intake.u_check.s2_sop_reg) &&
      (u_a.dut.u_tracker.u_intake.u_check.s2_eop_reg ==
       u_b.dut.u_tracker.u_intake.u_check.s2_eop_reg) &&
      (u_a.dut.u_tracker.u_intake.u_writer.s3_valid_reg ==
       u_b.dut.u_tracker.u_intake.u_writer.s3_valid_reg) &&
      (u_a.dut.u_tracker.u_intake.u_writer.s3_eop_reg ==
       u_b.dut.u_tracker.u_intake.u_writer.s3_eop_reg) &&
      (u_a.dut.u_tracker.u_intake.u_writer.wr_ctx_reg ==
       u_b.dut.u_tracker.u_intake.u_writer.wr_ctx_reg) &&
      (u_a.dut.u_tracker.u_intake.ctx_valid_reg == u_b.dut.u_tracker.u_intake.ctx_valid_reg) &&
      (u_a.dut.u_tracker.u_intake.ctx_closed_reg == u_b.dut.u_tracker.u_intake.ctx_closed_reg) &&
      (u_a.dut.u_tracker.u_intake.ctx_head_reg == u_b.dut.u_tracker.u_intake.ctx_head_reg) &&
      (u_a.dut.u_tracker.u_intake.ctx_tail_reg == u_b.dut.u_tracker.u_intake.ctx_tail_reg) &&
      (u_a.dut.u_tracker.u_intake.ctx_count_reg == u_b.dut.u_tracker.u_intake.ctx_count_reg) &&
      (u_a.dut.u_tracker.u_intake.head_valid_reg ==
       u_b.dut.u_tracker.u_intake.head_valid_reg) &&
      (u_a.dut.u_tracker.u_intake.head_closed_reg ==
       u_b.dut.u_tracker.u_intake.head_closed_reg) &&
      (u_a.dut.u_tracker.u_intake.head_onehot_reg ==
       u_b.dut.u_tracker.u_intake.head_onehot_reg) &&
      (u_a.dut.u_tracker.u_intake.rec_count_reg == u_b.dut.u_tracker.u_intake.rec_count_reg) &&
      (u_a.dut.u_tracker.u_intake.rec_waiting_reg ==
       u_b.dut.u_tracker.u_intake.rec_waiting_reg) &&
      (u_a.dut.u_tracker.u_intake.s2_before_reset_reg ==
       u_b.dut.u_tracker.u_intake.s2_before_reset_reg) &&
      (u_a.dut.u_tracker.u_intake.u_records.head_reg ==
       u_b.dut.u_tracker.u_intake.u_records.head_reg) &&
      (u_a.dut.u_tracker.u_intake.u_records.tail_reg ==
       u_b.dut.u_tracker.u_intake.u_records.tail_reg) &&
      (u_a.dut.u_tracker.u_intake.u_records.head_onehot_reg ==
       u_b.dut.u_tracker.u_intake.u_records.head_onehot_reg) &&
      (u_a.dut.u_tracker.u_intake.u_records.head_malformed_reg ==
       u_b.dut.u_tracker.u_intake.u_records.head_malformed_reg) && records_equal;

  // Runs that differ only in the receiver's inputs start from the same state, so the copies'
  // registers without a reset start equal as well
  always @* begin
    if (!started_reg) assume (intake_equal);
  end

  always @(posedge clk) begin
    if (rst_n && (INVARIANTS != 0)) begin
      a_inv_intake_equal : assert (intake_equal);
      a_inv_live_quiet : assert (!live_reg || quiet_reg);
    end
  end

  // Property: while the mode is live, both copies offer the same pieces and report the same
  // completion and timeout events, each field compared while its valid is set
  always @(posedge clk) begin
    if (rst_n && live_reg) begin
      a_read_isolated :
      assert ((ev_cpl_valid_a == ev_cpl_valid_b) &&
                                (!ev_cpl_valid_a ||
                                 ((ev_cpl_err_type_a == ev_cpl_err_type_b) &&
                                  (ev_cpl_reason_a == ev_cpl_reason_b) &&
                                  (ev_cpl_header_a == ev_cpl_header_b) &&
                                  (ev_cpl_epoch_a == ev_cpl_epoch_b))) &&
                                (ev_timeout_valid_a == ev_timeout_valid_b) &&
                                (!ev_timeout_valid_a ||
                                 ((ev_timeout_header_a == ev_timeout_header_b) &&
                                  (ev_timeout_epoch_a == ev_timeout_epoch_b))) &&
                                (piece_valid_a == piece_valid_b) &&
                                (!piece_valid_a ||
                                 ((piece_addr_a == piece_addr_b) &&
                                  (piece_length_a == piece_length_b) &&
                                  (piece_first_be_a == piece_first_be_b) &&
                                  (piece_last_be_a == piece_last_be_b) &&
                                  (piece_tag_a == piece_tag_b) && (piece_tc_a == piece_tc_b) &&
                                  (piece_attr_a == piece_attr_b))));
    end
  end

endmodule
