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
    input wire                     cpl_cfg_ext_tag_en,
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
    // moves, and the tick, which the path does not read. Index 0 is copy A, 1 copy B, and
    // each copy has its own once the mode is live.
    input wire [1:0]                      req_port_rst_n,
    input wire [1:0]                      containment,
    input wire [1:0]                      us_tick,
    input wire [1:0][   `IPN_SEQ_W-1:0]   fwd_retire_count,
    input wire [1:0][   `IPN_SEQ_W-1:0]   fwd_arrival_count,
    input wire [1:0][   `IPN_SEQ_W-1:0]   ret_retire_count,
    input wire [1:0][   `IPN_SEQ_W-1:0]   ret_arrival_count,
    input wire [1:0][   `IPN_MPS_W-1:0]   req_cfg_mps,
    input wire [1:0]                      piece_ready,
    input wire [1:0][   `IPN_SEQ_W-1:0]   cpl_stamp,
    input wire [1:0]                      rcpl_ready,
    input wire [1:0]                      rcpl_sent,
    input wire [1:0]                      cbuf_rd_en,
    input wire [1:0][`IPN_CBUF_ROW_W-1:0] cbuf_rd_row,
    input wire [1:0][  `IPN_ADDR_W-1:0]   np_push_addr,
    input wire [1:0][   `IPN_LEN_W-1:0]   np_push_length,
    input wire [1:0][    `IPN_BE_W-1:0]   np_push_first_be,
    input wire [1:0][    `IPN_BE_W-1:0]   np_push_last_be,
    input wire [1:0][   `IPN_RID_W-1:0]   np_push_requester_id,
    input wire [1:0][   `IPN_TAG_W-1:0]   np_push_tag,
    input wire [1:0][    `IPN_TC_W-1:0]   np_push_tc,
    input wire [1:0][  `IPN_ATTR_W-1:0]   np_push_attr,
    input wire [1:0][   `IPN_SEQ_W-1:0]   np_push_stamp,
    input wire [1:0]                      np_push_window,
    input wire [1:0]                      np_push_epoch
);

  localparam integer Records = 8;
  localparam integer HeaderW = 3 * 32;
  localparam integer RecordW = HeaderW + 2 + `IPN_SEQ_W;
  // Context list of 8 entries with a 3-bit index, record queue of 8
  localparam integer IntakeW = 8 + 3 + 8 + 8 + 3 + 3 + 4 + 2 + 8 + 4 + 2 + 3 + 3 + 8 + 1 + 1;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire cpl_rst_n = rst_n & cpl_port_rst_n;

  // Before the mode is live both copies see the same receiver. It goes live after the quiet
  // window has started and stays live.
  wire [1:0] quiet;
  reg        live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= live_reg | (live_in & quiet[0]);
    end
  end

  always @* begin
    if (!live_reg) begin
      assume (req_port_rst_n[0] == req_port_rst_n[1] && containment[0] == containment[1] &&
              us_tick[0] == us_tick[1] && fwd_retire_count[0] == fwd_retire_count[1] &&
              fwd_arrival_count[0] == fwd_arrival_count[1] &&
              ret_retire_count[0] == ret_retire_count[1] &&
              ret_arrival_count[0] == ret_arrival_count[1] && req_cfg_mps[0] == req_cfg_mps[1] &&
              piece_ready[0] == piece_ready[1] && cpl_stamp[0] == cpl_stamp[1] &&
              rcpl_ready[0] == rcpl_ready[1] && rcpl_sent[0] == rcpl_sent[1] &&
              cbuf_rd_en[0] == cbuf_rd_en[1] && cbuf_rd_row[0] == cbuf_rd_row[1]);
      assume (np_push_addr[0] == np_push_addr[1] && np_push_length[0] == np_push_length[1] &&
              np_push_first_be[0] == np_push_first_be[1] &&
              np_push_last_be[0] == np_push_last_be[1] &&
              np_push_requester_id[0] == np_push_requester_id[1] &&
              np_push_tag[0] == np_push_tag[1] && np_push_tc[0] == np_push_tc[1] &&
              np_push_attr[0] == np_push_attr[1] && np_push_stamp[0] == np_push_stamp[1] &&
              np_push_window[0] == np_push_window[1] && np_push_epoch[0] == np_push_epoch[1]);
    end
  end

  // Outputs toward the sender
  wire [1:0]                      piece_valid;
  wire [1:0][    `IPN_ADDR_W-1:0] piece_addr;
  wire [1:0][     `IPN_LEN_W-1:0] piece_length;
  wire [1:0][      `IPN_BE_W-1:0] piece_first_be;
  wire [1:0][      `IPN_BE_W-1:0] piece_last_be;
  wire [1:0][     `IPN_TAG_W-1:0] piece_tag;
  wire [1:0][      `IPN_TC_W-1:0] piece_tc;
  wire [1:0][    `IPN_ATTR_W-1:0] piece_attr;
  wire [1:0]                      ev_cpl_valid;
  wire [1:0][`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type;
  wire [1:0][  `IPN_REASON_W-1:0] ev_cpl_reason;
  wire [1:0][     `IPN_HDR_W-1:0] ev_cpl_header;
  wire [1:0]                      ev_cpl_epoch;
  wire [1:0]                      ev_timeout_valid;
  wire [1:0][     `IPN_HDR_W-1:0] ev_timeout_header;
  wire [1:0]                      ev_timeout_epoch;

  // Both copies take the helper invariants as given, because reads_quiet proves them
  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      ipn_read_path_quiet #(
          .INVARIANTS(INVARIANTS),
          .GIVEN     (1)
      ) u_path (
          .quiet_in             (quiet_in),
          .quiet                (quiet[copy]),
          .clk                  (clk),
          .rst_n                (rst_n),
          .req_rst_n            (rst_n & req_port_rst_n[copy]),
          .cpl_rst_n            (cpl_rst_n),
          .np_push_valid        (np_push_valid),
          .np_push_addr         (np_push_addr[copy]),
          .np_push_length       (np_push_length[copy]),
          .np_push_first_be     (np_push_first_be[copy]),
          .np_push_last_be      (np_push_last_be[copy]),
          .np_push_requester_id (np_push_requester_id[copy]),
          .np_push_tag          (np_push_tag[copy]),
          .np_push_tc           (np_push_tc[copy]),
          .np_push_attr         (np_push_attr[copy]),
          .np_push_stamp        (np_push_stamp[copy]),
          .np_push_window       (np_push_window[copy]),
          .np_push_epoch        (np_push_epoch[copy]),
          .np_release_valid     (),
          .fwd_retire_count     (fwd_retire_count[copy]),
          .fwd_arrival_count    (fwd_arrival_count[copy]),
          .ret_retire_count     (ret_retire_count[copy]),
          .ret_arrival_count    (ret_arrival_count[copy]),
          .cpl_cfg_mrrs         (cpl_cfg_mrrs),
          .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
          .cpl_cfg_ext_tag_en   (cpl_cfg_ext_tag_en),
          .cpl_cfg_bus          (cpl_cfg_bus),
          .cpl_cfg_device       (cpl_cfg_device),
          .req_cfg_mps          (req_cfg_mps[copy]),
          .containment          (containment[copy]),
          .us_tick              (us_tick[copy]),
          .time_us              (time_us),
          .cpl_timeout_us       (cpl_timeout_us),
          .piece_valid          (piece_valid[copy]),
          .piece_ready          (piece_ready[copy]),
          .piece_addr           (piece_addr[copy]),
          .piece_length         (piece_length[copy]),
          .piece_first_be       (piece_first_be[copy]),
          .piece_last_be        (piece_last_be[copy]),
          .piece_tag            (piece_tag[copy]),
          .piece_tc             (piece_tc[copy]),
          .piece_attr           (piece_attr[copy]),
          .cpl_beat_valid       (cpl_beat_valid),
          .cpl_beat_sop         (cpl_beat_sop),
          .cpl_beat_eop         (cpl_beat_eop),
          .cpl_beat_data        (cpl_beat_data),
          .cpl_beat_byte_valid  (cpl_beat_byte_valid),
          .cpl_valid            (cpl_valid),
          .cpl_header           (cpl_header),
          .cpl_poisoned         (cpl_poisoned),
          .cpl_malformed        (cpl_malformed),
          .cpl_stamp            (cpl_stamp[copy]),
          .rcpl_valid           (),
          .rcpl_ready           (rcpl_ready[copy]),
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
          .rcpl_sent            (rcpl_sent[copy]),
          .cbuf_rd_en           (cbuf_rd_en[copy]),
          .cbuf_rd_row          (cbuf_rd_row[copy]),
          .cbuf_rd_data         (),
          .ev_cpl_valid         (ev_cpl_valid[copy]),
          .ev_cpl_err_type      (ev_cpl_err_type[copy]),
          .ev_cpl_reason        (ev_cpl_reason[copy]),
          .ev_cpl_header        (ev_cpl_header[copy]),
          .ev_cpl_epoch         (ev_cpl_epoch[copy]),
          .ev_timeout_valid     (ev_timeout_valid[copy]),
          .ev_timeout_header    (ev_timeout_header[copy]),
          .ev_timeout_epoch     (ev_timeout_epoch[copy]),
          .ev_abort_valid       (),
          .ev_abort_header      (),
          .ev_abort_epoch       (),
          .win_busy             (),
          .empty                ()
      );

      // Control state of the intake's context list and record queue, and each record's
      // header and malformed flag
      wire [IntakeW-1:0] intake_state = {
        u_path.dut.u_tracker.u_intake.u_check.s1_valid_reg,
        u_path.dut.u_tracker.u_intake.u_check.s1_sop_reg,
        u_path.dut.u_tracker.u_intake.u_check.s1_eop_reg,
        u_path.dut.u_tracker.u_intake.u_check.s2_valid_reg,
        u_path.dut.u_tracker.u_intake.u_check.s2_sop_reg,
        u_path.dut.u_tracker.u_intake.u_check.s2_eop_reg,
        u_path.dut.u_tracker.u_intake.u_writer.s3_valid_reg,
        u_path.dut.u_tracker.u_intake.u_writer.s3_eop_reg,
        u_path.dut.u_tracker.u_intake.u_writer.wr_ctx_reg,
        u_path.dut.u_tracker.u_intake.ctx_valid_reg,
        u_path.dut.u_tracker.u_intake.ctx_closed_reg,
        u_path.dut.u_tracker.u_intake.ctx_head_reg,
        u_path.dut.u_tracker.u_intake.ctx_tail_reg,
        u_path.dut.u_tracker.u_intake.ctx_count_reg,
        u_path.dut.u_tracker.u_intake.head_valid_reg,
        u_path.dut.u_tracker.u_intake.head_closed_reg,
        u_path.dut.u_tracker.u_intake.head_onehot_reg,
        u_path.dut.u_tracker.u_intake.rec_count_reg,
        u_path.dut.u_tracker.u_intake.rec_waiting_reg,
        u_path.dut.u_tracker.u_intake.s2_before_reset_reg,
        u_path.dut.u_tracker.u_intake.u_records.head_reg,
        u_path.dut.u_tracker.u_intake.u_records.tail_reg,
        u_path.dut.u_tracker.u_intake.u_records.head_onehot_reg,
        u_path.dut.u_tracker.u_intake.u_records.head_malformed_reg,
        quiet[copy]
      };
      reg [Records*(HeaderW+1)-1:0] records;
      integer r;

      always @* begin
        for (r = 0; r < Records; r = r + 1) begin
          records[r*(HeaderW+1)+:HeaderW+1] = {
            u_path.dut.u_tracker.u_intake.u_records.fifo_reg[r][RecordW-1-:HeaderW],
            u_path.dut.u_tracker.u_intake.u_records.fifo_reg[r][0]
          };
        end
      end
    end
  endgenerate

  // Helper invariant: the intake's context list and record queue move with the completer
  // port alone, so they are equal in both copies
  wire intake_equal = (g_copy[0].intake_state == g_copy[1].intake_state) &&
      (g_copy[0].records == g_copy[1].records);

  // Runs that differ only in the receiver's inputs start from the same state, so the copies'
  // registers without a reset start equal as well
  always @* begin
    if (!started_reg) assume (intake_equal);
  end

  always @(posedge clk) begin
    if (rst_n && (INVARIANTS != 0)) begin
      a_inv_intake_equal : assert (intake_equal);
      a_inv_live_quiet : assert (!live_reg || quiet[0]);
    end
  end

  // Property: while the mode is live, both copies offer the same pieces and report the same
  // completion and timeout events, each field compared while its valid is set
  always @(posedge clk) begin
    if (rst_n && live_reg) begin
      a_read_isolated :
      assert ((ev_cpl_valid[0] == ev_cpl_valid[1]) &&
              (!ev_cpl_valid[0] ||
               ((ev_cpl_err_type[0] == ev_cpl_err_type[1]) &&
                (ev_cpl_reason[0] == ev_cpl_reason[1]) &&
                (ev_cpl_header[0] == ev_cpl_header[1]) &&
                (ev_cpl_epoch[0] == ev_cpl_epoch[1]))) &&
              (ev_timeout_valid[0] == ev_timeout_valid[1]) &&
              (!ev_timeout_valid[0] ||
               ((ev_timeout_header[0] == ev_timeout_header[1]) &&
                (ev_timeout_epoch[0] == ev_timeout_epoch[1]))) &&
              (piece_valid[0] == piece_valid[1]) &&
              (!piece_valid[0] ||
               ((piece_addr[0] == piece_addr[1]) && (piece_length[0] == piece_length[1]) &&
                (piece_first_be[0] == piece_first_be[1]) &&
                (piece_last_be[0] == piece_last_be[1]) && (piece_tag[0] == piece_tag[1]) &&
                (piece_tc[0] == piece_tc[1]) && (piece_attr[0] == piece_attr[1]))));
    end
  end

endmodule
