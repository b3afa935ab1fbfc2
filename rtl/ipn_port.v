// One bridge port: ingress parser, translator, local completer, receive credits and egress

`include "ipn_defs.vh"

module ipn_port #(
    parameter integer SIDE          = `IPN_SIDE_ID_HOST,
    parameter integer LUT_WINDOW_EN = 1,
    parameter integer DOORBELL_EN   = 1,
    parameter integer READ_PATH_EN  = 1
) (
    input wire clk,
    input wire rst_n,
    input wire partner_rst_n,

    // RX stream
    input  wire [   `IPN_DATA_W-1:0] s_rx_data,
    input  wire                      s_rx_valid,
    output wire                      s_rx_ready,
    input  wire                      s_rx_sop,
    input  wire                      s_rx_eop,
    input  wire [     `IPN_BV_W-1:0] s_rx_byte_valid,
    input  wire [`IPN_BAR_HIT_W-1:0] s_rx_bar_hit,
    input  wire                      s_rx_poison,

    // TX stream
    output wire [`IPN_DATA_W-1:0] m_tx_data,
    output wire                   m_tx_valid,
    input  wire                   m_tx_ready,
    output wire                   m_tx_sop,
    output wire                   m_tx_eop,
    output wire [  `IPN_BV_W-1:0] m_tx_byte_valid,
    output wire                   m_tx_poison,

    // partner credits
    input wire [  `IPN_HDR_CRED_W-1:0] partner_ph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_pd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_nph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_npd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_cplh_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_cpld_limit,
    input wire [`IPN_CRED_CLASSES-1:0] partner_infinite,

    // receive releases and initial credits
    output wire [  `IPN_REL_HDR_W-1:0] rx_release_ph,
    output wire [ `IPN_REL_DATA_W-1:0] rx_release_pd,
    output wire [  `IPN_REL_HDR_W-1:0] rx_release_nph,
    output wire [ `IPN_REL_DATA_W-1:0] rx_release_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_ph,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_pd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_nph,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_cplh,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_cpld,

    // config shadow of this port and the partner's Bus Master Enable
    input wire [   `IPN_BUS_W-1:0] cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cfg_device,
    input wire [  `IPN_ADDR_W-1:0] cfg_bar2_base,
    input wire [  `IPN_ADDR_W-1:0] cfg_bar4_base,
    input wire [   `IPN_MPS_W-1:0] cfg_mps,
    input wire                     cfg_bus_master_en,
    input wire                     cfg_msix_en,
    input wire                     cfg_msix_mask,
    input wire                     partner_bus_master_en,

    // live configuration
    input wire                                        live_epoch,
    input wire [                                 1:0] dwin_enable,
    input wire [                                 1:0] dwin_allow_posted,
    input wire [                                 1:0] dwin_allow_np,
    input wire [               2*`IPN_WIN_SIZE_W-1:0] dwin_size,
    input wire [                   2*`IPN_ADDR_W-1:0] dwin_target,
    input wire [                                 1:0] lwin_enable,
    input wire [                                 1:0] lwin_allow_posted,
    input wire [                                 1:0] lwin_allow_np,
    input wire [               2*`IPN_WIN_SIZE_W-1:0] lwin_size,
    input wire [                                 1:0] oneway_enable,
    input wire [                                 1:0] oneway_dir,
    input wire [            2*`IPN_SECURE_RANGES-1:0] secure_range_enable,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit,
    input wire                                        lock,
    input wire                                        containment,

    // one-way mode: early receiver filters of an entry, and the pacer
    input  wire        posted_filter,
    input  wire        peer_posted_filter,
    input  wire        pacer_stop,
    input  wire        rx_hold,
    input  wire [31:0] pacer_credits,
    input  wire [15:0] pacer_interval,
    output wire        exit_ready,

    // commit hold of this side's windows, and the segment table of its lookup-table window
    input  wire [     `IPN_WINDOWS-1:0] np_hold,
    output wire                         seg_lookup_en,
    output wire [  `IPN_SEG_ADDR_W-1:0] seg_lookup_addr,
    input  wire                         seg_lookup_valid,
    input  wire [`IPN_SEG_TARGET_W-1:0] seg_lookup_target,

    // decision events toward the error unit
    output wire                       ev_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_reason,
    output wire                       ev_posted,
    output wire                       ev_forwarded,
    output wire [     `IPN_HDR_W-1:0] ev_header,
    output wire                       ev_epoch,
    output wire                       bme_discard,
    input  wire [               31:0] drop_count,

    // received completions, toward the error unit and the inbound read path
    output wire                   cpl_valid,
    output wire [ `IPN_HDR_W-1:0] cpl_header,
    output wire                   cpl_poisoned,
    output wire                   cpl_malformed,
    output wire [ `IPN_SEQ_W-1:0] cpl_stamp,
    output wire                   cpl_beat_valid,
    output wire                   cpl_beat_sop,
    output wire                   cpl_beat_eop,
    output wire [`IPN_DATA_W-1:0] cpl_beat_data,
    output wire [  `IPN_BV_W-1:0] cpl_beat_byte_valid,

    // scratchpads
    output wire                                scratch_wr_valid,
    output wire [$clog2(`IPN_SCRATCHPADS)-1:0] scratch_wr_index,
    output wire [                        63:0] scratch_wr_data,
    output wire [                         7:0] scratch_wr_be,
    input  wire [     `IPN_SCRATCHPADS*32-1:0] scratch_rd_data,

    // outbound direction: posted queue entry and payload
    output wire                            outbound_alloc_valid,
    output wire                            outbound_alloc_sender,
    output wire [     `IPN_MAX_ROWS_W-1:0] outbound_alloc_rows,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] outbound_alloc_data_credits,
    input  wire                            outbound_alloc_ok,
    input  wire [          `IPN_SEQ_W-1:0] outbound_alloc_seq,
    input  wire [       `IPN_PQ_ROW_W-1:0] outbound_alloc_row,
    input  wire [          `IPN_SEQ_W-1:0] outbound_arrival_count,
    output wire                            outbound_pay_wr_valid,
    output wire [       `IPN_PQ_ROW_W-1:0] outbound_pay_wr_row,
    output wire [         `IPN_DATA_W-1:0] outbound_pay_wr_data,

    // outbound direction: posted records and credit releases
    output wire                          outbound_rec_wr_valid,
    output wire [        `IPN_SEQ_W-1:0] outbound_rec_wr_seq,
    output wire [  `IPN_PREC_KIND_W-1:0] outbound_rec_wr_kind,
    output wire [       `IPN_ADDR_W-1:0] outbound_rec_wr_addr,
    output wire [        `IPN_LEN_W-1:0] outbound_rec_wr_length,
    output wire [         `IPN_BE_W-1:0] outbound_rec_wr_first_be,
    output wire [         `IPN_BE_W-1:0] outbound_rec_wr_last_be,
    output wire [         `IPN_TC_W-1:0] outbound_rec_wr_tc,
    output wire [       `IPN_ATTR_W-1:0] outbound_rec_wr_attr,
    output wire [`IPN_BAR0_OFFSET_W-3:0] outbound_rec_wr_offset,
    input  wire                          outbound_release_valid,
    input  wire                          outbound_release_retired,
    input  wire [    `IPN_REL_HDR_W-1:0] outbound_retired_ph,
    input  wire [   `IPN_REL_DATA_W-1:0] outbound_retired_pd,
    input  wire [    `IPN_REL_HDR_W-1:0] outbound_quiet_ph,
    input  wire [   `IPN_REL_DATA_W-1:0] outbound_quiet_pd,

    // outbound direction: register writes as their records retire, and the queue's state
    input wire                          outbound_reg_wr_valid,
    input wire [`IPN_BAR0_OFFSET_W-3:0] outbound_reg_wr_offset,
    input wire [                  63:0] outbound_reg_wr_data,
    input wire [                   7:0] outbound_reg_wr_be,
    input wire                          outbound_registers_pending,
    input wire                          outbound_registers_walk,
    input wire                          outbound_records_clear,
    input wire [        `IPN_SEQ_W-1:0] outbound_retire_count,

    // a posted BAR0 write in the translator's last three stages, for the one-way entry
    output wire bar0_write_pending,

    // outbound direction: forwarded reads
    output wire                      outbound_np_push_valid,
    output wire [   `IPN_ADDR_W-1:0] outbound_np_push_addr,
    output wire [    `IPN_LEN_W-1:0] outbound_np_push_length,
    output wire [     `IPN_BE_W-1:0] outbound_np_push_first_be,
    output wire [     `IPN_BE_W-1:0] outbound_np_push_last_be,
    output wire [    `IPN_RID_W-1:0] outbound_np_push_requester_id,
    output wire [`IPN_REQ_TAG_W-1:0] outbound_np_push_tag,
    output wire [     `IPN_TC_W-1:0] outbound_np_push_tc,
    output wire [   `IPN_ATTR_W-1:0] outbound_np_push_attr,
    output wire [    `IPN_SEQ_W-1:0] outbound_np_push_stamp,
    output wire                      outbound_np_push_window,
    output wire                      outbound_np_push_epoch,
    input  wire                      outbound_np_release_valid,

    // outbound direction: completions returned for this port's reads
    input  wire                             outbound_rcpl_valid,
    output wire                             outbound_rcpl_ready,
    input  wire [    `IPN_CPL_STATUS_W-1:0] outbound_rcpl_status,
    input  wire [          `IPN_BCNT_W-1:0] outbound_rcpl_byte_count,
    input  wire [         `IPN_LADDR_W-1:0] outbound_rcpl_lower_addr,
    input  wire [           `IPN_RID_W-1:0] outbound_rcpl_requester_id,
    input  wire [       `IPN_REQ_TAG_W-1:0] outbound_rcpl_tag,
    input  wire [            `IPN_TC_W-1:0] outbound_rcpl_tc,
    input  wire [          `IPN_ATTR_W-1:0] outbound_rcpl_attr,
    input  wire [      `IPN_RCPL_LEN_W-1:0] outbound_rcpl_length,
    input  wire [      `IPN_CBUF_ROW_W-1:0] outbound_rcpl_row,
    input  wire [       `IPN_DW_LANE_W-1:0] outbound_rcpl_dw,
    input  wire                             outbound_rcpl_poison,
    input  wire [`IPN_RCPL_DATA_CRED_W-1:0] outbound_rcpl_data_credits,
    output wire                             outbound_rcpl_sent,
    output wire                             outbound_cbuf_rd_en,
    output wire [      `IPN_CBUF_ROW_W-1:0] outbound_cbuf_rd_row,
    input  wire [          `IPN_DATA_W-1:0] outbound_cbuf_rd_data,

    // inbound direction: posted queue head
    input  wire                      inbound_head_valid,
    input  wire [   `IPN_ADDR_W-1:0] inbound_head_addr,
    input  wire [    `IPN_LEN_W-1:0] inbound_head_length,
    input  wire [     `IPN_BE_W-1:0] inbound_head_first_be,
    input  wire [     `IPN_BE_W-1:0] inbound_head_last_be,
    input  wire [     `IPN_TC_W-1:0] inbound_head_tc,
    input  wire [   `IPN_ATTR_W-1:0] inbound_head_attr,
    input  wire [ `IPN_PQ_ROW_W-1:0] inbound_head_row,
    output wire                      inbound_head_retire,
    output wire                      inbound_head_discard,
    output wire                      inbound_head_started,
    output wire                      inbound_posted_idle,
    input  wire                      inbound_flush,
    input  wire [    `IPN_SEQ_W-1:0] inbound_retire_count,
    input  wire [    `IPN_SEQ_W-1:0] inbound_arrival_count,
    output wire                      inbound_pay_rd_en,
    output wire [ `IPN_PQ_ROW_W-1:0] inbound_pay_rd_row,
    input  wire [   `IPN_DATA_W-1:0] inbound_pay_rd_data,
    input  wire                      inbound_doorbell_valid,
    input  wire [`IPN_DOORBELLS-1:0] inbound_doorbell_bits,

    // inbound direction: read pieces issued on this port
    input  wire                   inbound_piece_valid,
    output wire                   inbound_piece_ready,
    input  wire [`IPN_ADDR_W-1:0] inbound_piece_addr,
    input  wire [ `IPN_LEN_W-1:0] inbound_piece_length,
    input  wire [  `IPN_BE_W-1:0] inbound_piece_first_be,
    input  wire [  `IPN_BE_W-1:0] inbound_piece_last_be,
    input  wire [ `IPN_TAG_W-1:0] inbound_piece_tag,
    input  wire [  `IPN_TC_W-1:0] inbound_piece_tc,
    input  wire [`IPN_ATTR_W-1:0] inbound_piece_attr
);

  // One-way role of this port
  localparam reg SideBit = (SIDE == `IPN_SIDE_ID_SECURE) ? `IPN_SIDE_SECURE : `IPN_SIDE_HOST;

  wire oneway_live;
  wire oneway_live_dir;
  wire oneway_sender;

  assign oneway_live     = live_epoch ? oneway_enable[1] : oneway_enable[0];
  assign oneway_live_dir = live_epoch ? oneway_dir[1] : oneway_dir[0];
  assign oneway_sender   = oneway_live & (oneway_live_dir == SideBit);

  // Parser records
  wire                            req_valid;
  wire                            req_posted;
  wire [         `IPN_KIND_W-1:0] req_kind;
  wire [          `IPN_HDR_W-1:0] req_header;
  wire [         `IPN_ADDR_W-1:0] req_addr;
  wire [          `IPN_LEN_W-1:0] req_length;
  wire [           `IPN_BE_W-1:0] req_first_be;
  wire [           `IPN_BE_W-1:0] req_last_be;
  wire [          `IPN_RID_W-1:0] req_requester_id;
  wire [      `IPN_REQ_TAG_W-1:0] req_tag;
  wire [           `IPN_TC_W-1:0] req_tc;
  wire [         `IPN_ATTR_W-1:0] req_attr;
  wire [                     1:0] req_at;
  wire [      `IPN_BAR_HIT_W-1:0] req_bar_hit;
  wire [                    63:0] req_immediate;
  wire                            req_poisoned;
  wire                            req_malformed;
  wire                            req_has_entry;
  wire                            req_sender_full;
  wire                            req_sender;
  wire                            req_np_overflow;
  wire [          `IPN_SEQ_W-1:0] req_seq;
  wire [       `IPN_PQ_ROW_W-1:0] req_row;
  wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits;
  wire [          `IPN_SEQ_W-1:0] req_stamp;
  wire                            rx_posted_valid;
  wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits;
  wire                            rx_posted_queued;
  wire                            rx_np_valid;
  wire [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits;
  wire                            rx_np_room;

  // Translator decisions
  wire                            reg_wr_valid;
  wire [  `IPN_BAR0_OFFSET_W-3:0] reg_wr_offset;
  wire [                    63:0] reg_wr_data;
  wire [                     7:0] reg_wr_be;
  wire                            np_valid;
  wire [    `IPN_NP_ACTION_W-1:0] np_action;
  wire [         `IPN_KIND_W-1:0] np_kind;
  wire [          `IPN_RID_W-1:0] np_requester_id;
  wire [      `IPN_REQ_TAG_W-1:0] np_tag;
  wire [           `IPN_TC_W-1:0] np_tc;
  wire [         `IPN_ATTR_W-1:0] np_attr;
  wire [          `IPN_LEN_W-1:0] np_length;
  wire [           `IPN_BE_W-1:0] np_first_be;
  wire [           `IPN_BE_W-1:0] np_last_be;
  wire [         `IPN_ADDR_W-1:0] np_addr;
  wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits;
  wire [          `IPN_SEQ_W-1:0] np_stamp;
  wire                            np_window;
  wire                            np_epoch;

  // Local completions
  wire                            bar0_rd_valid;
  wire [  `IPN_BAR0_OFFSET_W-3:0] bar0_rd_offset;
  wire [                    63:0] bar0_rd_data;
  wire                            lcpl_valid;
  wire                            lcpl_ready;
  wire [   `IPN_CPL_STATUS_W-1:0] lcpl_status;
  wire [         `IPN_BCNT_W-1:0] lcpl_byte_count;
  wire [        `IPN_LADDR_W-1:0] lcpl_lower_addr;
  wire [          `IPN_RID_W-1:0] lcpl_requester_id;
  wire [      `IPN_REQ_TAG_W-1:0] lcpl_tag;
  wire [           `IPN_TC_W-1:0] lcpl_tc;
  wire [         `IPN_ATTR_W-1:0] lcpl_attr;
  wire [                     1:0] lcpl_length;
  wire [                    63:0] lcpl_data;
  wire                            lcpl_locked;
  wire                            lcpl_stamp_en;
  wire [          `IPN_SEQ_W-1:0] lcpl_stamp;
  wire                            np_release_valid;
  wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits;

  // MSI-X writes
  wire                            msix_valid;
  wire                            msix_ready;
  wire [         `IPN_ADDR_W-1:0] msix_addr;
  wire [                    31:0] msix_data;

  // Egress commands
  wire                            cmd_valid;
  wire                            cmd_ready;
  wire                            cmd_posted;
  wire [          `IPN_HDR_W-1:0] cmd_header;
  wire                            cmd_header_4dw;
  wire [                     6:0] cmd_length;
  wire [                    11:0] cmd_src_dw;
  wire [                    63:0] cmd_data;
  wire                            cmd_last_piece;
  wire [                     4:0] cmd_data_credits;
  wire                            cmd_return;
  wire                            cmd_poison;
  wire [     `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row;
  wire [      `IPN_DW_LANE_W-1:0] cmd_cbuf_dw;
  wire                            discard_req;
  wire                            builder_idle;
  wire                            refund_valid;
  wire [                     1:0] refund_ph;
  wire [                     5:0] refund_pd;

  // The posted row of a request is only needed by the posted queue
  wire                            unused_request_row;

  assign unused_request_row = ^{req_row};

  // Reserved bits of the pacer register
  wire unused_pacer_bits;

  assign unused_pacer_bits = ^{pacer_credits[31:24], pacer_credits[11:8]};

  // Forwarded reads
  assign outbound_np_push_valid = np_valid && (np_action == `IPN_NP_FORWARD);
  assign outbound_np_push_addr = np_addr;
  assign outbound_np_push_length = np_length;
  assign outbound_np_push_first_be = np_first_be;
  assign outbound_np_push_last_be = np_last_be;
  assign outbound_np_push_requester_id = np_requester_id;
  assign outbound_np_push_tag = np_tag;
  assign outbound_np_push_tc = np_tc;
  assign outbound_np_push_attr = np_attr;
  assign outbound_np_push_stamp = np_stamp;
  assign outbound_np_push_window = np_window;
  assign outbound_np_push_epoch = np_epoch;

  // ------------------------------------------------------------------
  // Ingress
  ipn_rx_parser u_parser (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_rx_data             (s_rx_data),
      .s_rx_valid            (s_rx_valid),
      .s_rx_ready            (s_rx_ready),
      .rx_hold               (rx_hold),
      .s_rx_sop              (s_rx_sop),
      .s_rx_eop              (s_rx_eop),
      .s_rx_byte_valid       (s_rx_byte_valid),
      .s_rx_bar_hit          (s_rx_bar_hit),
      .s_rx_poison           (s_rx_poison),
      .cfg_mps               (cfg_mps),
      .oneway_sender         (oneway_sender),
      .alloc_valid           (outbound_alloc_valid),
      .alloc_sender          (outbound_alloc_sender),
      .alloc_rows            (outbound_alloc_rows),
      .alloc_data_credits    (outbound_alloc_data_credits),
      .alloc_ok              (outbound_alloc_ok),
      .alloc_seq             (outbound_alloc_seq),
      .alloc_row             (outbound_alloc_row),
      .posted_arrival_count  (outbound_arrival_count),
      .pay_wr_valid          (outbound_pay_wr_valid),
      .pay_wr_row            (outbound_pay_wr_row),
      .pay_wr_data           (outbound_pay_wr_data),
      .req_valid             (req_valid),
      .req_posted            (req_posted),
      .req_kind              (req_kind),
      .req_header            (req_header),
      .req_addr              (req_addr),
      .req_length            (req_length),
      .req_first_be          (req_first_be),
      .req_last_be           (req_last_be),
      .req_requester_id      (req_requester_id),
      .req_tag               (req_tag),
      .req_tc                (req_tc),
      .req_attr              (req_attr),
      .req_at                (req_at),
      .req_bar_hit           (req_bar_hit),
      .req_immediate         (req_immediate),
      .req_poisoned          (req_poisoned),
      .req_malformed         (req_malformed),
      .req_has_entry         (req_has_entry),
      .req_sender_full       (req_sender_full),
      .req_sender            (req_sender),
      .req_np_overflow       (req_np_overflow),
      .req_seq               (req_seq),
      .req_row               (req_row),
      .req_data_credits      (req_data_credits),
      .req_stamp             (req_stamp),
      .cpl_valid             (cpl_valid),
      .cpl_header            (cpl_header),
      .cpl_poisoned          (cpl_poisoned),
      .cpl_malformed         (cpl_malformed),
      .cpl_stamp             (cpl_stamp),
      .cpl_beat_valid        (cpl_beat_valid),
      .cpl_beat_sop          (cpl_beat_sop),
      .cpl_beat_eop          (cpl_beat_eop),
      .cpl_beat_data         (cpl_beat_data),
      .cpl_beat_byte_valid   (cpl_beat_byte_valid),
      .rx_posted_valid       (rx_posted_valid),
      .rx_posted_data_credits(rx_posted_data_credits),
      .rx_posted_queued      (rx_posted_queued),
      .rx_np_valid           (rx_np_valid),
      .rx_np_data_credits    (rx_np_data_credits),
      .rx_np_room            (rx_np_room)
  );

  wire                            held_valid;
  wire                            held_posted;
  wire [         `IPN_KIND_W-1:0] held_kind;
  wire [          `IPN_HDR_W-1:0] held_header;
  wire [         `IPN_ADDR_W-1:0] held_addr;
  wire [          `IPN_LEN_W-1:0] held_length;
  wire [           `IPN_BE_W-1:0] held_first_be;
  wire [           `IPN_BE_W-1:0] held_last_be;
  wire [          `IPN_RID_W-1:0] held_requester_id;
  wire [      `IPN_REQ_TAG_W-1:0] held_tag;
  wire [           `IPN_TC_W-1:0] held_tc;
  wire [         `IPN_ATTR_W-1:0] held_attr;
  wire [                     1:0] held_at;
  wire [      `IPN_BAR_HIT_W-1:0] held_bar_hit;
  wire [                    63:0] held_immediate;
  wire                            held_poisoned;
  wire                            held_malformed;
  wire                            held_has_entry;
  wire                            held_sender_full;
  wire                            held_sender;
  wire                            held_np_overflow;
  wire [          `IPN_SEQ_W-1:0] held_seq;
  wire [`IPN_TLP_DATA_CRED_W-1:0] held_data_credits;
  wire [          `IPN_SEQ_W-1:0] held_stamp;

  // Commit hold of non-posted requests
  ipn_np_hold u_np_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold            (np_hold),
      .req_valid       (req_valid),
      .req_posted      (req_posted),
      .req_kind        (req_kind),
      .req_header      (req_header),
      .req_addr        (req_addr),
      .req_length      (req_length),
      .req_first_be    (req_first_be),
      .req_last_be     (req_last_be),
      .req_requester_id(req_requester_id),
      .req_tag         (req_tag),
      .req_tc          (req_tc),
      .req_attr        (req_attr),
      .req_at          (req_at),
      .req_bar_hit     (req_bar_hit),
      .req_immediate   (req_immediate),
      .req_poisoned    (req_poisoned),
      .req_malformed   (req_malformed),
      .req_has_entry   (req_has_entry),
      .req_sender_full (req_sender_full),
      .req_sender      (req_sender),
      .req_np_overflow (req_np_overflow),
      .req_seq         (req_seq),
      .req_data_credits(req_data_credits),
      .req_stamp       (req_stamp),
      .fwd_valid       (held_valid),
      .fwd_posted      (held_posted),
      .fwd_kind        (held_kind),
      .fwd_header      (held_header),
      .fwd_addr        (held_addr),
      .fwd_length      (held_length),
      .fwd_first_be    (held_first_be),
      .fwd_last_be     (held_last_be),
      .fwd_requester_id(held_requester_id),
      .fwd_tag         (held_tag),
      .fwd_tc          (held_tc),
      .fwd_attr        (held_attr),
      .fwd_at          (held_at),
      .fwd_bar_hit     (held_bar_hit),
      .fwd_immediate   (held_immediate),
      .fwd_poisoned    (held_poisoned),
      .fwd_malformed   (held_malformed),
      .fwd_has_entry   (held_has_entry),
      .fwd_sender_full (held_sender_full),
      .fwd_sender      (held_sender),
      .fwd_np_overflow (held_np_overflow),
      .fwd_seq         (held_seq),
      .fwd_data_credits(held_data_credits),
      .fwd_stamp       (held_stamp)
  );

  ipn_xlate #(
      .SIDE         (SIDE),
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_xlate (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (held_valid),
      .req_posted         (held_posted),
      .req_kind           (held_kind),
      .req_header         (held_header),
      .req_addr           (held_addr),
      .req_length         (held_length),
      .req_first_be       (held_first_be),
      .req_last_be        (held_last_be),
      .req_requester_id   (held_requester_id),
      .req_tag            (held_tag),
      .req_tc             (held_tc),
      .req_attr           (held_attr),
      .req_at             (held_at),
      .req_bar_hit        (held_bar_hit),
      .req_immediate      (held_immediate),
      .req_poisoned       (held_poisoned),
      .req_malformed      (held_malformed),
      .req_has_entry      (held_has_entry),
      .req_sender_full    (held_sender_full),
      .req_sender         (held_sender),
      .req_np_overflow    (held_np_overflow),
      .req_seq            (held_seq),
      .req_stamp          (held_stamp),
      .req_data_credits   (held_data_credits),
      .live_epoch         (live_epoch),
      .dwin_enable        (dwin_enable),
      .dwin_allow_posted  (dwin_allow_posted),
      .dwin_allow_np      (dwin_allow_np),
      .dwin_size          (dwin_size),
      .dwin_target        (dwin_target),
      .lwin_enable        (lwin_enable),
      .lwin_allow_posted  (lwin_allow_posted),
      .lwin_allow_np      (lwin_allow_np),
      .lwin_size          (lwin_size),
      .seg_lookup_en      (seg_lookup_en),
      .seg_lookup_addr    (seg_lookup_addr),
      .seg_lookup_valid   (seg_lookup_valid),
      .seg_lookup_target  (seg_lookup_target),
      .oneway_enable      (oneway_enable),
      .oneway_dir         (oneway_dir),
      .secure_range_enable(secure_range_enable),
      .secure_range_base  (secure_range_base),
      .secure_range_limit (secure_range_limit),
      .lock               (lock),
      .containment        (containment),
      .posted_filter      (posted_filter),
      .peer_posted_filter (peer_posted_filter),
      .records_clear      (outbound_records_clear),
      .bar0_write_pending (bar0_write_pending),
      .cfg_bar2_base      (cfg_bar2_base),
      .cfg_bar4_base      (cfg_bar4_base),
      .dest_in_reset      (~partner_rst_n),
      .dest_bus_master_en (partner_bus_master_en),
      .rec_wr_valid       (outbound_rec_wr_valid),
      .rec_wr_seq         (outbound_rec_wr_seq),
      .rec_wr_kind        (outbound_rec_wr_kind),
      .rec_wr_addr        (outbound_rec_wr_addr),
      .rec_wr_length      (outbound_rec_wr_length),
      .rec_wr_first_be    (outbound_rec_wr_first_be),
      .rec_wr_last_be     (outbound_rec_wr_last_be),
      .rec_wr_tc          (outbound_rec_wr_tc),
      .rec_wr_attr        (outbound_rec_wr_attr),
      .rec_wr_offset      (outbound_rec_wr_offset),
      .reg_wr_valid       (reg_wr_valid),
      .reg_wr_offset      (reg_wr_offset),
      .reg_wr_data        (reg_wr_data),
      .reg_wr_be          (reg_wr_be),
      .np_valid           (np_valid),
      .np_action          (np_action),
      .np_kind            (np_kind),
      .np_requester_id    (np_requester_id),
      .np_tag             (np_tag),
      .np_tc              (np_tc),
      .np_attr            (np_attr),
      .np_length          (np_length),
      .np_first_be        (np_first_be),
      .np_last_be         (np_last_be),
      .np_addr            (np_addr),
      .np_data_credits    (np_data_credits),
      .np_stamp           (np_stamp),
      .np_window          (np_window),
      .np_epoch           (np_epoch),
      .ev_valid           (ev_valid),
      .ev_err_type        (ev_err_type),
      .ev_reason          (ev_reason),
      .ev_posted          (ev_posted),
      .ev_forwarded       (ev_forwarded),
      .ev_header          (ev_header),
      .ev_epoch           (ev_epoch)
  );

  ipn_local_cpl u_local_cpl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .oneway_sender           (oneway_sender),
      .np_valid                (np_valid),
      .np_action               (np_action),
      .np_kind                 (np_kind),
      .np_requester_id         (np_requester_id),
      .np_tag                  (np_tag),
      .np_tc                   (np_tc),
      .np_attr                 (np_attr),
      .np_length               (np_length),
      .np_first_be             (np_first_be),
      .np_last_be              (np_last_be),
      .np_addr                 (np_addr),
      .np_data_credits         (np_data_credits),
      .np_stamp                (np_stamp),
      .posted_registers_pending(outbound_registers_pending),
      .posted_registers_walk   (outbound_registers_walk),
      .posted_retire_count     (outbound_retire_count),
      .posted_arrival_count    (outbound_arrival_count),
      .bar0_rd_valid           (bar0_rd_valid),
      .bar0_rd_offset          (bar0_rd_offset),
      .bar0_rd_data            (bar0_rd_data),
      .drop_count              (drop_count),
      .return_arrival_count    (inbound_arrival_count),
      .cpl_valid               (lcpl_valid),
      .cpl_ready               (lcpl_ready),
      .cpl_status              (lcpl_status),
      .cpl_byte_count          (lcpl_byte_count),
      .cpl_lower_addr          (lcpl_lower_addr),
      .cpl_requester_id        (lcpl_requester_id),
      .cpl_tag                 (lcpl_tag),
      .cpl_tc                  (lcpl_tc),
      .cpl_attr                (lcpl_attr),
      .cpl_length              (lcpl_length),
      .cpl_data                (lcpl_data),
      .cpl_locked              (lcpl_locked),
      .cpl_stamp_en            (lcpl_stamp_en),
      .cpl_stamp               (lcpl_stamp),
      .np_release_valid        (np_release_valid),
      .np_release_data_credits (np_release_data_credits)
  );

  ipn_rx_credit u_rx_credit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .posted_release_valid   (outbound_release_valid),
      .posted_release_retired (outbound_release_retired),
      .posted_retired_ph      (outbound_retired_ph),
      .posted_retired_pd      (outbound_retired_pd),
      .posted_quiet_ph        (outbound_quiet_ph),
      .posted_quiet_pd        (outbound_quiet_pd),
      .np_release_valid       (np_release_valid),
      .np_release_data_credits(np_release_data_credits),
      .read_release_valid     (outbound_np_release_valid),
      .rx_posted_valid        (rx_posted_valid),
      .rx_posted_data_credits (rx_posted_data_credits),
      .rx_posted_queued       (rx_posted_queued),
      .rx_np_valid            (rx_np_valid),
      .rx_np_data_credits     (rx_np_data_credits),
      .rx_np_room             (rx_np_room),
      .oneway_sender          (oneway_sender),
      .pacer_stop             (pacer_stop),
      .pacer_header_credits   (pacer_credits[7:0]),
      .pacer_data_credits     (pacer_credits[23:12]),
      .pacer_interval         (pacer_interval),
      .exit_ready             (exit_ready),
      .rx_release_ph          (rx_release_ph),
      .rx_release_pd          (rx_release_pd),
      .rx_release_nph         (rx_release_nph),
      .rx_release_npd         (rx_release_npd),
      .rx_init_ph             (rx_init_ph),
      .rx_init_pd             (rx_init_pd),
      .rx_init_nph            (rx_init_nph),
      .rx_init_npd            (rx_init_npd),
      .rx_init_cplh           (rx_init_cplh),
      .rx_init_cpld           (rx_init_cpld)
  );

  // ------------------------------------------------------------------
  // Doorbells, MSI-X and BAR0 registers
  // A register write comes from the translator or from the outbound queue, never from both
  // in one cycle, because the translator writes only while no record of the port is queued.
  // The queue's valid picks the fields, so that the structural check of one-way mode sees the
  // queue's fields fold away with its valid held at zero.
  wire                          register_wr_valid;
  wire [`IPN_BAR0_OFFSET_W-3:0] register_wr_offset;
  wire [                  63:0] register_wr_data;
  wire [                   7:0] register_wr_be;

  assign register_wr_valid = reg_wr_valid || outbound_reg_wr_valid;
  assign register_wr_offset = outbound_reg_wr_valid ? outbound_reg_wr_offset : reg_wr_offset;
  assign register_wr_data = outbound_reg_wr_valid ? outbound_reg_wr_data : reg_wr_data;
  assign register_wr_be = outbound_reg_wr_valid ? outbound_reg_wr_be : reg_wr_be;

  if (DOORBELL_EN != 0) begin : g_doorbell
    ipn_doorbell #(
        .SIDE(SIDE)
    ) u_doorbell (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_wr_valid     (register_wr_valid),
        .reg_wr_offset    (register_wr_offset),
        .reg_wr_data      (register_wr_data),
        .reg_wr_be        (register_wr_be),
        .ring_valid       (inbound_doorbell_valid),
        .ring_bits        (inbound_doorbell_bits),
        .bar0_rd_valid    (bar0_rd_valid),
        .bar0_rd_offset   (bar0_rd_offset),
        .bar0_rd_data     (bar0_rd_data),
        .scratch_wr_valid (scratch_wr_valid),
        .scratch_wr_index (scratch_wr_index),
        .scratch_wr_data  (scratch_wr_data),
        .scratch_wr_be    (scratch_wr_be),
        .scratch_rd_data  (scratch_rd_data),
        .cfg_msix_en      (cfg_msix_en),
        .cfg_msix_mask    (cfg_msix_mask),
        .cfg_bus_master_en(cfg_bus_master_en),
        .oneway_blocked   (oneway_sender),
        .msix_valid       (msix_valid),
        .msix_ready       (msix_ready),
        .msix_addr        (msix_addr),
        .msix_data        (msix_data)
    );
  end else begin : g_no_doorbell
    wire unused_doorbell;

    assign unused_doorbell = ^{
        register_wr_valid,
        register_wr_offset,
        register_wr_data,
        register_wr_be,
        inbound_doorbell_valid,
        inbound_doorbell_bits,
        bar0_rd_valid,
        bar0_rd_offset,
        scratch_rd_data,
        cfg_msix_en,
        cfg_msix_mask,
        msix_ready
    };

    // The doorbell offsets of BAR0 read as zero
    assign bar0_rd_data = 64'd0;
    assign scratch_wr_valid = 1'b0;
    assign scratch_wr_index = {$clog2(`IPN_SCRATCHPADS) {1'b0}};
    assign scratch_wr_data = 64'd0;
    assign scratch_wr_be = 8'd0;
    assign msix_valid = 1'b0;
    assign msix_addr = {`IPN_ADDR_W{1'b0}};
    assign msix_data = 32'd0;
  end

  // ------------------------------------------------------------------
  // Egress
  ipn_tx_arbiter u_tx_arbiter (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (inbound_head_valid),
      .head_addr         (inbound_head_addr),
      .head_length       (inbound_head_length),
      .head_first_be     (inbound_head_first_be),
      .head_last_be      (inbound_head_last_be),
      .head_tc           (inbound_head_tc),
      .head_attr         (inbound_head_attr),
      .head_row          (inbound_head_row),
      .head_retire       (inbound_head_retire),
      .flush             (inbound_flush),
      .retire_count      (inbound_retire_count),
      .arrival_count     (inbound_arrival_count),
      .oneway_sender     (oneway_sender),
      .cpl_valid         (lcpl_valid),
      .cpl_ready         (lcpl_ready),
      .cpl_status        (lcpl_status),
      .cpl_byte_count    (lcpl_byte_count),
      .cpl_lower_addr    (lcpl_lower_addr),
      .cpl_requester_id  (lcpl_requester_id),
      .cpl_tag           (lcpl_tag),
      .cpl_tc            (lcpl_tc),
      .cpl_attr          (lcpl_attr),
      .cpl_length        (lcpl_length),
      .cpl_data          (lcpl_data),
      .cpl_locked        (lcpl_locked),
      .cpl_stamp_en      (lcpl_stamp_en),
      .cpl_stamp         (lcpl_stamp),
      .piece_valid       (inbound_piece_valid),
      .piece_ready       (inbound_piece_ready),
      .piece_addr        (inbound_piece_addr),
      .piece_length      (inbound_piece_length),
      .piece_first_be    (inbound_piece_first_be),
      .piece_last_be     (inbound_piece_last_be),
      .piece_tag         (inbound_piece_tag),
      .piece_tc          (inbound_piece_tc),
      .piece_attr        (inbound_piece_attr),
      .rcpl_valid        (outbound_rcpl_valid),
      .rcpl_ready        (outbound_rcpl_ready),
      .rcpl_status       (outbound_rcpl_status),
      .rcpl_byte_count   (outbound_rcpl_byte_count),
      .rcpl_lower_addr   (outbound_rcpl_lower_addr),
      .rcpl_requester_id (outbound_rcpl_requester_id),
      .rcpl_tag          (outbound_rcpl_tag),
      .rcpl_tc           (outbound_rcpl_tc),
      .rcpl_attr         (outbound_rcpl_attr),
      .rcpl_length       (outbound_rcpl_length),
      .rcpl_row          (outbound_rcpl_row),
      .rcpl_dw           (outbound_rcpl_dw),
      .rcpl_poison       (outbound_rcpl_poison),
      .rcpl_data_credits (outbound_rcpl_data_credits),
      .msix_valid        (msix_valid),
      .msix_ready        (msix_ready),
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
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd_posted        (cmd_posted),
      .cmd_header        (cmd_header),
      .cmd_header_4dw    (cmd_header_4dw),
      .cmd_length        (cmd_length),
      .cmd_src_dw        (cmd_src_dw),
      .cmd_data          (cmd_data),
      .cmd_last_piece    (cmd_last_piece),
      .cmd_data_credits  (cmd_data_credits),
      .cmd_return        (cmd_return),
      .cmd_poison        (cmd_poison),
      .cmd_cbuf_row      (cmd_cbuf_row),
      .cmd_cbuf_dw       (cmd_cbuf_dw),
      .discard_req       (discard_req),
      .builder_idle      (builder_idle),
      .refund_valid      (refund_valid),
      .refund_ph         (refund_ph),
      .refund_pd         (refund_pd)
  );

  ipn_tx_builder u_tx_builder (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (inbound_flush),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_posted      (cmd_posted),
      .cmd_header      (cmd_header),
      .cmd_header_4dw  (cmd_header_4dw),
      .cmd_length      (cmd_length),
      .cmd_src_dw      (cmd_src_dw),
      .cmd_data        (cmd_data),
      .cmd_last_piece  (cmd_last_piece),
      .cmd_data_credits(cmd_data_credits),
      .cmd_return      (cmd_return),
      .cmd_poison      (cmd_poison),
      .cmd_cbuf_row    (cmd_cbuf_row),
      .cmd_cbuf_dw     (cmd_cbuf_dw),
      .discard_req     (discard_req),
      .idle            (builder_idle),
      .posted_idle     (inbound_posted_idle),
      .refund_valid    (refund_valid),
      .refund_ph       (refund_ph),
      .refund_pd       (refund_pd),
      .pay_rd_en       (inbound_pay_rd_en),
      .pay_rd_row      (inbound_pay_rd_row),
      .pay_rd_data     (inbound_pay_rd_data),
      .head_retire     (inbound_head_retire),
      .head_discard    (inbound_head_discard),
      .head_started    (inbound_head_started),
      .bme_discard     (bme_discard),
      .cbuf_rd_en      (outbound_cbuf_rd_en),
      .cbuf_rd_row     (outbound_cbuf_rd_row),
      .cbuf_rd_data    (outbound_cbuf_rd_data),
      .rcpl_sent       (outbound_rcpl_sent),
      .m_tx_data       (m_tx_data),
      .m_tx_valid      (m_tx_valid),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (m_tx_sop),
      .m_tx_eop        (m_tx_eop),
      .m_tx_byte_valid (m_tx_byte_valid),
      .m_tx_poison     (m_tx_poison)
  );

endmodule
