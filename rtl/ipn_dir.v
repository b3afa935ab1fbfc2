// One direction of the bridge, from its ingress port to its egress port: posted queue and read path

`include "ipn_defs.vh"

module ipn_dir #(
    parameter integer SIDE         = `IPN_SIDE_ID_HOST,
    parameter integer READ_PATH_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire ingress_rst_n,
    input wire egress_rst_n,

    // ingress: posted queue entry and payload
    input  wire                            ingress_alloc_valid,
    input  wire                            ingress_alloc_sender,
    input  wire [     `IPN_MAX_ROWS_W-1:0] ingress_alloc_rows,
    input  wire [`IPN_TLP_DATA_CRED_W-1:0] ingress_alloc_data_credits,
    output wire                            ingress_alloc_ok,
    output wire [          `IPN_SEQ_W-1:0] ingress_alloc_seq,
    output wire [       `IPN_PQ_ROW_W-1:0] ingress_alloc_row,
    input  wire                            ingress_pay_wr_valid,
    input  wire [       `IPN_PQ_ROW_W-1:0] ingress_pay_wr_row,
    input  wire [         `IPN_DATA_W-1:0] ingress_pay_wr_data,

    // ingress: posted records and credit releases
    input  wire                          ingress_rec_wr_valid,
    input  wire [        `IPN_SEQ_W-1:0] ingress_rec_wr_seq,
    input  wire [  `IPN_PREC_KIND_W-1:0] ingress_rec_wr_kind,
    input  wire [       `IPN_ADDR_W-1:0] ingress_rec_wr_addr,
    input  wire [        `IPN_LEN_W-1:0] ingress_rec_wr_length,
    input  wire [         `IPN_BE_W-1:0] ingress_rec_wr_first_be,
    input  wire [         `IPN_BE_W-1:0] ingress_rec_wr_last_be,
    input  wire [         `IPN_TC_W-1:0] ingress_rec_wr_tc,
    input  wire [       `IPN_ATTR_W-1:0] ingress_rec_wr_attr,
    input  wire [`IPN_BAR0_OFFSET_W-3:0] ingress_rec_wr_offset,
    output wire                          ingress_release_valid,
    output wire                          ingress_release_retired,
    output wire [    `IPN_REL_HDR_W-1:0] ingress_retired_ph,
    output wire [   `IPN_REL_DATA_W-1:0] ingress_retired_pd,
    output wire [    `IPN_REL_HDR_W-1:0] ingress_quiet_ph,
    output wire [   `IPN_REL_DATA_W-1:0] ingress_quiet_pd,

    // ingress: register writes that leave the posted queue, back to their own port
    output wire                          ingress_reg_wr_valid,
    output wire [`IPN_BAR0_OFFSET_W-3:0] ingress_reg_wr_offset,
    output wire [                  63:0] ingress_reg_wr_data,
    output wire [                   7:0] ingress_reg_wr_be,
    output wire                          ingress_registers_pending,
    output wire                          ingress_registers_walk,
    output wire                          ingress_records_clear,

    // posted order of this direction and of the return direction
    output wire [`IPN_SEQ_W-1:0] arrival_count,
    output wire [`IPN_SEQ_W-1:0] retire_count,
    input  wire [`IPN_SEQ_W-1:0] return_arrival_count,
    input  wire [`IPN_SEQ_W-1:0] return_retire_count,

    // egress: posted queue head
    output wire                      egress_head_valid,
    output wire [   `IPN_ADDR_W-1:0] egress_head_addr,
    output wire [    `IPN_LEN_W-1:0] egress_head_length,
    output wire [     `IPN_BE_W-1:0] egress_head_first_be,
    output wire [     `IPN_BE_W-1:0] egress_head_last_be,
    output wire [     `IPN_TC_W-1:0] egress_head_tc,
    output wire [   `IPN_ATTR_W-1:0] egress_head_attr,
    output wire [ `IPN_PQ_ROW_W-1:0] egress_head_row,
    input  wire                      egress_head_retire,
    input  wire                      egress_head_discard,
    input  wire                      egress_head_started,
    input  wire                      egress_posted_idle,
    output wire                      egress_flush,
    input  wire                      egress_pay_rd_en,
    input  wire [ `IPN_PQ_ROW_W-1:0] egress_pay_rd_row,
    output wire [   `IPN_DATA_W-1:0] egress_pay_rd_data,
    output wire                      egress_doorbell_valid,
    output wire [`IPN_DOORBELLS-1:0] egress_doorbell_bits,

    // discarded posted records, toward the error unit
    output wire       discard_valid,
    output wire [6:0] discard_count,
    output wire       discard_cause_egress,

    // configuration and time for the read path
    input wire [   `IPN_MPS_W-1:0] ingress_cfg_mps,
    input wire [   `IPN_BUS_W-1:0] ingress_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] ingress_cfg_device,
    input wire [  `IPN_MRRS_W-1:0] egress_cfg_mrrs,
    input wire                     egress_cfg_bus_master_en,
    input wire                     egress_cfg_ext_tag_en,
    input wire [   `IPN_BUS_W-1:0] egress_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] egress_cfg_device,
    input wire                     containment,
    input wire                     us_tick,
    input wire [    `IPN_US_W-1:0] time_us,
    input wire [    `IPN_US_W-1:0] cpl_timeout_us,

    // ingress: forwarded reads
    input  wire                      ingress_np_push_valid,
    input  wire [   `IPN_ADDR_W-1:0] ingress_np_push_addr,
    input  wire [    `IPN_LEN_W-1:0] ingress_np_push_length,
    input  wire [     `IPN_BE_W-1:0] ingress_np_push_first_be,
    input  wire [     `IPN_BE_W-1:0] ingress_np_push_last_be,
    input  wire [    `IPN_RID_W-1:0] ingress_np_push_requester_id,
    input  wire [`IPN_REQ_TAG_W-1:0] ingress_np_push_tag,
    input  wire [     `IPN_TC_W-1:0] ingress_np_push_tc,
    input  wire [   `IPN_ATTR_W-1:0] ingress_np_push_attr,
    input  wire [    `IPN_SEQ_W-1:0] ingress_np_push_stamp,
    input  wire                      ingress_np_push_window,
    input  wire                      ingress_np_push_epoch,
    output wire                      ingress_np_release_valid,

    // egress: read pieces
    output wire                   egress_piece_valid,
    input  wire                   egress_piece_ready,
    output wire [`IPN_ADDR_W-1:0] egress_piece_addr,
    output wire [ `IPN_LEN_W-1:0] egress_piece_length,
    output wire [  `IPN_BE_W-1:0] egress_piece_first_be,
    output wire [  `IPN_BE_W-1:0] egress_piece_last_be,
    output wire [ `IPN_TAG_W-1:0] egress_piece_tag,
    output wire [  `IPN_TC_W-1:0] egress_piece_tc,
    output wire [`IPN_ATTR_W-1:0] egress_piece_attr,

    // egress: completions received for the pieces
    input wire                   egress_cpl_beat_valid,
    input wire                   egress_cpl_beat_sop,
    input wire                   egress_cpl_beat_eop,
    input wire [`IPN_DATA_W-1:0] egress_cpl_beat_data,
    input wire [  `IPN_BV_W-1:0] egress_cpl_beat_byte_valid,
    input wire                   egress_cpl_valid,
    input wire [ `IPN_HDR_W-1:0] egress_cpl_header,
    input wire                   egress_cpl_poisoned,
    input wire                   egress_cpl_malformed,
    input wire [ `IPN_SEQ_W-1:0] egress_cpl_stamp,

    // ingress: returned completions and their data
    output wire                             ingress_rcpl_valid,
    input  wire                             ingress_rcpl_ready,
    output wire [    `IPN_CPL_STATUS_W-1:0] ingress_rcpl_status,
    output wire [          `IPN_BCNT_W-1:0] ingress_rcpl_byte_count,
    output wire [         `IPN_LADDR_W-1:0] ingress_rcpl_lower_addr,
    output wire [           `IPN_RID_W-1:0] ingress_rcpl_requester_id,
    output wire [       `IPN_REQ_TAG_W-1:0] ingress_rcpl_tag,
    output wire [            `IPN_TC_W-1:0] ingress_rcpl_tc,
    output wire [          `IPN_ATTR_W-1:0] ingress_rcpl_attr,
    output wire [      `IPN_RCPL_LEN_W-1:0] ingress_rcpl_length,
    output wire [      `IPN_CBUF_ROW_W-1:0] ingress_rcpl_row,
    output wire [       `IPN_DW_LANE_W-1:0] ingress_rcpl_dw,
    output wire                             ingress_rcpl_poison,
    output wire [`IPN_RCPL_DATA_CRED_W-1:0] ingress_rcpl_data_credits,
    input  wire                             ingress_rcpl_sent,
    input  wire                             ingress_cbuf_rd_en,
    input  wire [      `IPN_CBUF_ROW_W-1:0] ingress_cbuf_rd_row,
    output wire [          `IPN_DATA_W-1:0] ingress_cbuf_rd_data,

    // read path events toward the error unit
    output wire                       ev_cpl_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_cpl_reason,
    output wire [     `IPN_HDR_W-1:0] ev_cpl_header,
    output wire                       ev_cpl_epoch,
    output wire                       ev_timeout_valid,
    output wire [     `IPN_HDR_W-1:0] ev_timeout_header,
    output wire                       ev_timeout_epoch,
    output wire                       ev_abort_valid,
    output wire [     `IPN_HDR_W-1:0] ev_abort_header,
    output wire                       ev_abort_epoch,

    // commit drain and one-way entry
    output wire [`IPN_WINDOWS-1:0] win_busy,
    output wire                    empty,
    output wire                    send_empty
);

  wire [`IPN_SEQ_W-1:0] head_seq;
  wire                  queue_send_empty;

  // The posted queue's head sequence number is not needed outside it
  wire                  unused_head_seq;

  assign unused_head_seq = ^{head_seq};

  // The queue reads its own head address, so it drives a wire here and the output is a
  // plain copy. The top connects this output to an element of a port array, which
  // elaboration flags for an output that is also read inside.
  wire [`IPN_ADDR_W-1:0] head_addr;

  assign egress_head_addr = head_addr;

  // ------------------------------------------------------------------
  // Posted queue
  ipn_posted_queue u_posted_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingress_rst_n       (ingress_rst_n),
      .egress_rst_n        (egress_rst_n),
      .alloc_valid         (ingress_alloc_valid),
      .alloc_sender        (ingress_alloc_sender),
      .alloc_rows          (ingress_alloc_rows),
      .alloc_data_credits  (ingress_alloc_data_credits),
      .alloc_ok            (ingress_alloc_ok),
      .alloc_seq           (ingress_alloc_seq),
      .alloc_row           (ingress_alloc_row),
      .arrival_count       (arrival_count),
      .pay_wr_valid        (ingress_pay_wr_valid),
      .pay_wr_row          (ingress_pay_wr_row),
      .pay_wr_data         (ingress_pay_wr_data),
      .rec_wr_valid        (ingress_rec_wr_valid),
      .rec_wr_seq          (ingress_rec_wr_seq),
      .rec_wr_kind         (ingress_rec_wr_kind),
      .rec_wr_addr         (ingress_rec_wr_addr),
      .rec_wr_length       (ingress_rec_wr_length),
      .rec_wr_first_be     (ingress_rec_wr_first_be),
      .rec_wr_last_be      (ingress_rec_wr_last_be),
      .rec_wr_tc           (ingress_rec_wr_tc),
      .rec_wr_attr         (ingress_rec_wr_attr),
      .rec_wr_offset       (ingress_rec_wr_offset),
      .head_valid          (egress_head_valid),
      .head_seq            (head_seq),
      .head_addr           (head_addr),
      .head_length         (egress_head_length),
      .head_first_be       (egress_head_first_be),
      .head_last_be        (egress_head_last_be),
      .head_tc             (egress_head_tc),
      .head_attr           (egress_head_attr),
      .head_row            (egress_head_row),
      .head_retire         (egress_head_retire),
      .head_discard        (egress_head_discard),
      .head_started        (egress_head_started),
      .flush               (egress_flush),
      .pay_rd_en           (egress_pay_rd_en),
      .pay_rd_row          (egress_pay_rd_row),
      .pay_rd_data         (egress_pay_rd_data),
      .retire_count        (retire_count),
      .release_valid       (ingress_release_valid),
      .release_retired     (ingress_release_retired),
      .retired_ph          (ingress_retired_ph),
      .retired_pd          (ingress_retired_pd),
      .quiet_ph            (ingress_quiet_ph),
      .quiet_pd            (ingress_quiet_pd),
      .discard_valid       (discard_valid),
      .discard_count       (discard_count),
      .discard_cause_egress(discard_cause_egress),
      .doorbell_valid      (egress_doorbell_valid),
      .doorbell_bits       (egress_doorbell_bits),
      .register_valid      (ingress_reg_wr_valid),
      .register_offset     (ingress_reg_wr_offset),
      .register_data       (ingress_reg_wr_data),
      .register_be         (ingress_reg_wr_be),
      .register_pending    (ingress_registers_pending),
      .register_walk       (ingress_registers_walk),
      .records_clear       (ingress_records_clear),
      .send_empty          (queue_send_empty)
  );

  // The one-way entry also waits for the last beat of a write to leave the egress port,
  // because a reset of the ingress port would poison the beats still held there.
  assign send_empty = queue_send_empty & egress_posted_idle;

  // ------------------------------------------------------------------
  // Read path
  if (READ_PATH_EN != 0) begin : g_read_path
    wire                  request_rst_n;
    wire                  complete_rst_n;
    wire [`IPN_HDR_W-1:0] abort_header;

    assign request_rst_n = rst_n & ingress_rst_n;
    assign complete_rst_n = rst_n & egress_rst_n;

    // The builder puts X's completer ID into the CA completion and the read path leaves
    // those bits zero, so we OR the same ID into the logged header (DW1 bits 31:16).
    assign ev_abort_header = {
      abort_header[`IPN_HDR_W-1:64],
      abort_header[63:48] | {ingress_cfg_bus, ingress_cfg_device, 3'b000},
      abort_header[47:0]
    };

    ipn_read_path #(
        .SIDE(SIDE)
    ) u_read_path (
        .clk                  (clk),
        .rst_n                (rst_n),
        .req_rst_n            (request_rst_n),
        .cpl_rst_n            (complete_rst_n),
        .np_push_valid        (ingress_np_push_valid),
        .np_push_addr         (ingress_np_push_addr),
        .np_push_length       (ingress_np_push_length),
        .np_push_first_be     (ingress_np_push_first_be),
        .np_push_last_be      (ingress_np_push_last_be),
        .np_push_requester_id (ingress_np_push_requester_id),
        .np_push_tag          (ingress_np_push_tag),
        .np_push_tc           (ingress_np_push_tc),
        .np_push_attr         (ingress_np_push_attr),
        .np_push_stamp        (ingress_np_push_stamp),
        .np_push_window       (ingress_np_push_window),
        .np_push_epoch        (ingress_np_push_epoch),
        .np_release_valid     (ingress_np_release_valid),
        .fwd_retire_count     (retire_count),
        .fwd_arrival_count    (arrival_count),
        .ret_retire_count     (return_retire_count),
        .ret_arrival_count    (return_arrival_count),
        .cpl_cfg_mrrs         (egress_cfg_mrrs),
        .cpl_cfg_bus_master_en(egress_cfg_bus_master_en),
        .cpl_cfg_ext_tag_en   (egress_cfg_ext_tag_en),
        .cpl_cfg_bus          (egress_cfg_bus),
        .cpl_cfg_device       (egress_cfg_device),
        .req_cfg_mps          (ingress_cfg_mps),
        .containment          (containment),
        .us_tick              (us_tick),
        .time_us              (time_us),
        .cpl_timeout_us       (cpl_timeout_us),
        .piece_valid          (egress_piece_valid),
        .piece_ready          (egress_piece_ready),
        .piece_addr           (egress_piece_addr),
        .piece_length         (egress_piece_length),
        .piece_first_be       (egress_piece_first_be),
        .piece_last_be        (egress_piece_last_be),
        .piece_tag            (egress_piece_tag),
        .piece_tc             (egress_piece_tc),
        .piece_attr           (egress_piece_attr),
        .cpl_beat_valid       (egress_cpl_beat_valid),
        .cpl_beat_sop         (egress_cpl_beat_sop),
        .cpl_beat_eop         (egress_cpl_beat_eop),
        .cpl_beat_data        (egress_cpl_beat_data),
        .cpl_beat_byte_valid  (egress_cpl_beat_byte_valid),
        .cpl_valid            (egress_cpl_valid),
        .cpl_header           (egress_cpl_header),
        .cpl_poisoned         (egress_cpl_poisoned),
        .cpl_malformed        (egress_cpl_malformed),
        .cpl_stamp            (egress_cpl_stamp),
        .rcpl_valid           (ingress_rcpl_valid),
        .rcpl_ready           (ingress_rcpl_ready),
        .rcpl_status          (ingress_rcpl_status),
        .rcpl_byte_count      (ingress_rcpl_byte_count),
        .rcpl_lower_addr      (ingress_rcpl_lower_addr),
        .rcpl_requester_id    (ingress_rcpl_requester_id),
        .rcpl_tag             (ingress_rcpl_tag),
        .rcpl_tc              (ingress_rcpl_tc),
        .rcpl_attr            (ingress_rcpl_attr),
        .rcpl_length          (ingress_rcpl_length),
        .rcpl_row             (ingress_rcpl_row),
        .rcpl_dw              (ingress_rcpl_dw),
        .rcpl_poison          (ingress_rcpl_poison),
        .rcpl_data_credits    (ingress_rcpl_data_credits),
        .rcpl_sent            (ingress_rcpl_sent),
        .cbuf_rd_en           (ingress_cbuf_rd_en),
        .cbuf_rd_row          (ingress_cbuf_rd_row),
        .cbuf_rd_data         (ingress_cbuf_rd_data),
        .ev_cpl_valid         (ev_cpl_valid),
        .ev_cpl_err_type      (ev_cpl_err_type),
        .ev_cpl_reason        (ev_cpl_reason),
        .ev_cpl_header        (ev_cpl_header),
        .ev_cpl_epoch         (ev_cpl_epoch),
        .ev_timeout_valid     (ev_timeout_valid),
        .ev_timeout_header    (ev_timeout_header),
        .ev_timeout_epoch     (ev_timeout_epoch),
        .ev_abort_valid       (ev_abort_valid),
        .ev_abort_header      (abort_header),
        .ev_abort_epoch       (ev_abort_epoch),
        .win_busy             (win_busy),
        .empty                (empty)
    );
  end else begin : g_no_read_path
    wire unused_read_path;

    assign unused_read_path = ^{
        return_arrival_count,
        return_retire_count,
        ingress_cfg_mps,
        ingress_cfg_bus,
        ingress_cfg_device,
        egress_cfg_mrrs,
        egress_cfg_bus_master_en,
        egress_cfg_ext_tag_en,
        egress_cfg_bus,
        egress_cfg_device,
        containment,
        us_tick,
        time_us,
        cpl_timeout_us,
        ingress_np_push_valid,
        ingress_np_push_addr,
        ingress_np_push_length,
        ingress_np_push_first_be,
        ingress_np_push_last_be,
        ingress_np_push_requester_id,
        ingress_np_push_tag,
        ingress_np_push_tc,
        ingress_np_push_attr,
        ingress_np_push_stamp,
        ingress_np_push_window,
        ingress_np_push_epoch,
        egress_piece_ready,
        egress_cpl_beat_valid,
        egress_cpl_beat_sop,
        egress_cpl_beat_eop,
        egress_cpl_beat_data,
        egress_cpl_beat_byte_valid,
        egress_cpl_valid,
        egress_cpl_header,
        egress_cpl_poisoned,
        egress_cpl_malformed,
        egress_cpl_stamp,
        ingress_rcpl_ready,
        ingress_rcpl_sent,
        ingress_cbuf_rd_en,
        ingress_cbuf_rd_row
    };

    // Nothing is queued, issued or returned, and the commit drain is always empty
    assign ingress_np_release_valid = 1'b0;
    assign egress_piece_valid = 1'b0;
    assign egress_piece_addr = {`IPN_ADDR_W{1'b0}};
    assign egress_piece_length = {`IPN_LEN_W{1'b0}};
    assign egress_piece_first_be = {`IPN_BE_W{1'b0}};
    assign egress_piece_last_be = {`IPN_BE_W{1'b0}};
    assign egress_piece_tag = {`IPN_TAG_W{1'b0}};
    assign egress_piece_tc = {`IPN_TC_W{1'b0}};
    assign egress_piece_attr = {`IPN_ATTR_W{1'b0}};
    assign ingress_rcpl_valid = 1'b0;
    assign ingress_rcpl_status = {`IPN_CPL_STATUS_W{1'b0}};
    assign ingress_rcpl_byte_count = {`IPN_BCNT_W{1'b0}};
    assign ingress_rcpl_lower_addr = {`IPN_LADDR_W{1'b0}};
    assign ingress_rcpl_requester_id = {`IPN_RID_W{1'b0}};
    assign ingress_rcpl_tag = {`IPN_REQ_TAG_W{1'b0}};
    assign ingress_rcpl_tc = {`IPN_TC_W{1'b0}};
    assign ingress_rcpl_attr = {`IPN_ATTR_W{1'b0}};
    assign ingress_rcpl_length = {`IPN_RCPL_LEN_W{1'b0}};
    assign ingress_rcpl_row = {`IPN_CBUF_ROW_W{1'b0}};
    assign ingress_rcpl_dw = {`IPN_DW_LANE_W{1'b0}};
    assign ingress_rcpl_poison = 1'b0;
    assign ingress_rcpl_data_credits = {`IPN_RCPL_DATA_CRED_W{1'b0}};
    assign ingress_cbuf_rd_data = {`IPN_DATA_W{1'b0}};
    assign ev_cpl_valid = 1'b0;
    assign ev_cpl_err_type = `IPN_ERR_NONE;
    assign ev_cpl_reason = `IPN_REASON_NONE;
    assign ev_cpl_header = {`IPN_HDR_W{1'b0}};
    assign ev_cpl_epoch = 1'b0;
    assign ev_timeout_valid = 1'b0;
    assign ev_timeout_header = {`IPN_HDR_W{1'b0}};
    assign ev_timeout_epoch = 1'b0;
    assign ev_abort_valid = 1'b0;
    assign ev_abort_header = {`IPN_HDR_W{1'b0}};
    assign ev_abort_epoch = 1'b0;
    assign win_busy = {`IPN_WINDOWS{1'b0}};
    assign empty = 1'b1;
  end

endmodule
