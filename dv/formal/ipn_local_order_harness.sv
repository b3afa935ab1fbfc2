// Egress arbiter proof: a stamped local completion leaves only behind the posted writes its
// stamp counts

`include "ipn_defs.vh"

module ipn_local_order_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    // Posted queue toward this port
    input wire write_arrives,
    input wire write_retires,
    input wire queue_flush,

    // Local completer: a BAR0 read takes the queue's arrival count as its stamp
    input wire cpl_offer,
    input wire cpl_stamp_en,
    input wire oneway_sender,

    // Every other input of the arbiter is free
    input wire head_valid,
    input wire [  `IPN_ADDR_W-1:0] head_addr,
    input wire [   `IPN_LEN_W-1:0] head_length,
    input wire [    `IPN_BE_W-1:0] head_first_be,
    input wire [    `IPN_BE_W-1:0] head_last_be,
    input wire [    `IPN_TC_W-1:0] head_tc,
    input wire [  `IPN_ATTR_W-1:0] head_attr,
    input wire [`IPN_PQ_ROW_W-1:0] head_row,
    input wire head_retire,
    input wire flush,
    input wire [`IPN_CPL_STATUS_W-1:0] cpl_status,
    input wire [      `IPN_BCNT_W-1:0] cpl_byte_count,
    input wire [     `IPN_LADDR_W-1:0] cpl_lower_addr,
    input wire [       `IPN_RID_W-1:0] cpl_requester_id,
    input wire [   `IPN_REQ_TAG_W-1:0] cpl_tag,
    input wire [        `IPN_TC_W-1:0] cpl_tc,
    input wire [      `IPN_ATTR_W-1:0] cpl_attr,
    input wire [                  1:0] cpl_length,
    input wire [                 63:0] cpl_data,
    input wire cpl_locked,
    input wire piece_valid,
    input wire [`IPN_ADDR_W-1:0] piece_addr,
    input wire [ `IPN_LEN_W-1:0] piece_length,
    input wire [  `IPN_BE_W-1:0] piece_first_be,
    input wire [  `IPN_BE_W-1:0] piece_last_be,
    input wire [ `IPN_TAG_W-1:0] piece_tag,
    input wire [  `IPN_TC_W-1:0] piece_tc,
    input wire [`IPN_ATTR_W-1:0] piece_attr,
    input wire rcpl_valid,
    input wire [    `IPN_CPL_STATUS_W-1:0] rcpl_status,
    input wire [          `IPN_BCNT_W-1:0] rcpl_byte_count,
    input wire [         `IPN_LADDR_W-1:0] rcpl_lower_addr,
    input wire [           `IPN_RID_W-1:0] rcpl_requester_id,
    input wire [       `IPN_REQ_TAG_W-1:0] rcpl_tag,
    input wire [            `IPN_TC_W-1:0] rcpl_tc,
    input wire [          `IPN_ATTR_W-1:0] rcpl_attr,
    input wire [      `IPN_RCPL_LEN_W-1:0] rcpl_length,
    input wire [      `IPN_CBUF_ROW_W-1:0] rcpl_row,
    input wire [       `IPN_DW_LANE_W-1:0] rcpl_dw,
    input wire rcpl_poison,
    input wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input wire msix_valid,
    input wire [`IPN_ADDR_W-1:0] msix_addr,
    input wire [           31:0] msix_data,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_ph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_pd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_nph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_npd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_cplh_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_cpld_limit,
    input wire [`IPN_CRED_CLASSES-1:0] partner_infinite,
    input wire [       `IPN_BUS_W-1:0] cfg_bus,
    input wire [    `IPN_DEVICE_W-1:0] cfg_device,
    input wire [       `IPN_MPS_W-1:0] cfg_mps,
    input wire cfg_bus_master_en,
    input wire cmd_ready,
    input wire builder_idle,
    input wire refund_valid,
    input wire [                             1:0] refund_ph,
    input wire [         `IPN_RCPL_DATA_CRED_W:0] refund_pd
);

  localparam integer SeqW = `IPN_SEQ_W;
  localparam integer Entries = `IPN_PQ_ENTRIES;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Queue counts
  wire [SeqW-1:0] arrival_count;
  wire [SeqW-1:0] retire_count;
  wire [SeqW-1:0] queued;

  ipn_write_counts #(
      .SeqW   (SeqW),
      .Entries(Entries)
  ) u_counts (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_arrives(write_arrives),
      .write_retires(write_retires),
      .queue_flush  (queue_flush),
      .arrival_count(arrival_count),
      .retire_count (retire_count),
      .queued       (queued)
  );

  // The local completer holds its completion and stamp until the arbiter takes it
  wire cpl_ready;
  reg cpl_valid_reg;
  reg cpl_stamp_en_reg;
  reg [SeqW-1:0] cpl_stamp_reg;
  reg [SeqW-1:0] cpl_ahead_reg;
  wire retired_one = write_retires && !queue_flush;
  wire load = cpl_offer && (!cpl_valid_reg || cpl_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_reg <= 1'b0;
      cpl_ahead_reg <= 0;
    end else if (load) begin
      cpl_valid_reg    <= 1'b1;
      cpl_stamp_en_reg <= cpl_stamp_en;
      cpl_stamp_reg    <= arrival_count;
      cpl_ahead_reg    <= queue_flush ? 0 : queued - {{(SeqW - 1) {1'b0}}, retired_one};
    end else begin
      if (cpl_ready) begin
        cpl_valid_reg <= 1'b0;
      end
      if (queue_flush) begin
        cpl_ahead_reg <= 0;
      end else if (retired_one && (cpl_ahead_reg != 0)) begin
        cpl_ahead_reg <= cpl_ahead_reg - 1'b1;
      end
    end
  end

  // The mode in the cycle before, because the arbiter judges the stamp a cycle ahead
  reg oneway_past_reg;
  always @(posedge clk) oneway_past_reg <= oneway_sender;

  wire [SeqW-1:0] stamp_ahead = cpl_stamp_reg - retire_count;
  wire counts_ok = (queued <= Entries) && (cpl_ahead_reg <= queued) &&
      (cpl_ahead_reg == 0 || (stamp_ahead == cpl_ahead_reg));

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (counts_ok);
      end
      if (cpl_ready && cpl_stamp_en_reg && !oneway_sender && !oneway_past_reg) begin
        a_local_behind_writes : assert (cpl_ahead_reg == 0);
      end
    end
  end

  ipn_tx_arbiter dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (head_valid),
      .head_addr         (head_addr),
      .head_length       (head_length),
      .head_first_be     (head_first_be),
      .head_last_be      (head_last_be),
      .head_tc           (head_tc),
      .head_attr         (head_attr),
      .head_row          (head_row),
      .head_retire       (head_retire),
      .flush             (flush),
      .retire_count      (retire_count),
      .arrival_count     (arrival_count),
      .oneway_sender     (oneway_sender),
      .cpl_valid         (cpl_valid_reg),
      .cpl_ready         (cpl_ready),
      .cpl_status        (cpl_status),
      .cpl_byte_count    (cpl_byte_count),
      .cpl_lower_addr    (cpl_lower_addr),
      .cpl_requester_id  (cpl_requester_id),
      .cpl_tag           (cpl_tag),
      .cpl_tc            (cpl_tc),
      .cpl_attr          (cpl_attr),
      .cpl_length        (cpl_length),
      .cpl_data          (cpl_data),
      .cpl_locked        (cpl_locked),
      .cpl_stamp_en      (cpl_stamp_en_reg),
      .cpl_stamp         (cpl_stamp_reg),
      .piece_valid       (piece_valid),
      .piece_ready       (),
      .piece_addr        (piece_addr),
      .piece_length      (piece_length),
      .piece_first_be    (piece_first_be),
      .piece_last_be     (piece_last_be),
      .piece_tag         (piece_tag),
      .piece_tc          (piece_tc),
      .piece_attr        (piece_attr),
      .rcpl_valid        (rcpl_valid),
      .rcpl_ready        (),
      .rcpl_status       (rcpl_status),
      .rcpl_byte_count   (rcpl_byte_count),
      .rcpl_lower_addr   (rcpl_lower_addr),
      .rcpl_requester_id (rcpl_requester_id),
      .rcpl_tag          (rcpl_tag),
      .rcpl_tc           (rcpl_tc),
      .rcpl_attr         (rcpl_attr),
      .rcpl_length       (rcpl_length),
      .rcpl_row          (rcpl_row),
      .rcpl_dw           (rcpl_dw),
      .rcpl_poison       (rcpl_poison),
      .rcpl_data_credits (rcpl_data_credits),
      .msix_valid        (msix_valid),
      .msix_ready        (),
      .msix_addr         (msix_addr),
      .msix_data         (msix_data),
      .partner_ph_limit  (partner_ph_limit),
      .partner_pd_limit  (partner_pd_limit),
      .partner_nph_limit (partner_nph_limit),
      .partner_npd_limit (partner_npd_limit),
      .partner_cplh_limit(partner_cplh_limit),
      .partner_cpld_limit(partner_cpld_limit),
      .partner_infinite  (partner_infinite),
      .cfg_bus           (cfg_bus),
      .cfg_device        (cfg_device),
      .cfg_mps           (cfg_mps),
      .cfg_bus_master_en (cfg_bus_master_en),
      .cmd_valid         (),
      .cmd_ready         (cmd_ready),
      .cmd_posted        (),
      .cmd_header        (),
      .cmd_header_4dw    (),
      .cmd_length        (),
      .cmd_src_dw        (),
      .cmd_data          (),
      .cmd_last_piece    (),
      .cmd_data_credits  (),
      .cmd_return        (),
      .cmd_poison        (),
      .cmd_cbuf_row      (),
      .cmd_cbuf_dw       (),
      .discard_req       (),
      .builder_idle      (builder_idle),
      .refund_valid      (refund_valid),
      .refund_ph         (refund_ph),
      .refund_pd         (refund_pd)
  );

endmodule
