// Posted queue, arbiter and builder of one port, for the builder benches
// The bench declares cbuf_rd_data ahead of this file and drives it.

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ingress_rst_n = 1'b1;
  logic egress_rst_n = 1'b1;
  wire  logic_rst_n = rst_n & egress_rst_n;

  always #2 clk = ~clk;

  // Queue inputs from the ingress side
  logic                            alloc_valid = 1'b0;
  logic [     `IPN_MAX_ROWS_W-1:0] alloc_rows = '0;
  logic [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits = '0;
  wire                             alloc_ok;
  wire  [          `IPN_SEQ_W-1:0] alloc_seq;
  wire  [       `IPN_PQ_ROW_W-1:0] alloc_row;
  wire  [          `IPN_SEQ_W-1:0] arrival_count;
  logic                            pay_wr_valid = 1'b0;
  logic [       `IPN_PQ_ROW_W-1:0] pay_wr_row = '0;
  logic [         `IPN_DATA_W-1:0] pay_wr_data = '0;
  logic                            rec_wr_valid = 1'b0;
  logic [          `IPN_SEQ_W-1:0] rec_wr_seq = '0;
  logic [    `IPN_PREC_KIND_W-1:0] rec_wr_kind = '0;
  logic [         `IPN_ADDR_W-1:0] rec_wr_addr = '0;
  logic [          `IPN_LEN_W-1:0] rec_wr_length = '0;
  logic [           `IPN_BE_W-1:0] rec_wr_first_be = '0;
  logic [           `IPN_BE_W-1:0] rec_wr_last_be = '0;
  logic [           `IPN_TC_W-1:0] rec_wr_tc = '0;
  logic [         `IPN_ATTR_W-1:0] rec_wr_attr = '0;
  logic [  `IPN_BAR0_OFFSET_W-3:0] rec_wr_offset = '0;

  // Register writes back to the ingress port
  wire                             register_valid;
  wire  [  `IPN_BAR0_OFFSET_W-3:0] register_offset;
  wire  [                    63:0] register_data;
  wire  [                     7:0] register_be;
  wire                             register_pending;
  wire                             register_walk;
  wire                             records_clear;

  // Queue to egress
  wire                             head_valid;
  wire  [          `IPN_SEQ_W-1:0] head_seq;
  wire  [         `IPN_ADDR_W-1:0] head_addr;
  wire  [          `IPN_LEN_W-1:0] head_length;
  wire  [           `IPN_BE_W-1:0] head_first_be;
  wire  [           `IPN_BE_W-1:0] head_last_be;
  wire  [           `IPN_TC_W-1:0] head_tc;
  wire  [         `IPN_ATTR_W-1:0] head_attr;
  wire  [       `IPN_PQ_ROW_W-1:0] head_row;
  wire                             head_retire;
  wire                             head_discard;
  wire                             head_started;
  wire                             flush;
  wire                             pay_rd_en;
  wire  [       `IPN_PQ_ROW_W-1:0] pay_rd_row;
  wire  [         `IPN_DATA_W-1:0] pay_rd_data;
  wire  [          `IPN_SEQ_W-1:0] retire_count;
  wire                             release_valid;
  wire                             release_retired;
  wire  [      `IPN_REL_HDR_W-1:0] retired_ph;
  wire  [     `IPN_REL_DATA_W-1:0] retired_pd;
  wire  [      `IPN_REL_HDR_W-1:0] quiet_ph;
  wire  [     `IPN_REL_DATA_W-1:0] quiet_pd;
  wire                             discard_valid;
  wire  [                     6:0] discard_count;
  wire                             discard_cause_egress;
  wire                             doorbell_valid;
  wire  [      `IPN_DOORBELLS-1:0] doorbell_bits;
  wire                             send_empty;

  // Local completer
  logic                            cpl_valid = 1'b0;
  wire                             cpl_ready;
  logic [   `IPN_CPL_STATUS_W-1:0] cpl_status = '0;
  logic [         `IPN_BCNT_W-1:0] cpl_byte_count = '0;
  logic [        `IPN_LADDR_W-1:0] cpl_lower_addr = '0;
  logic [          `IPN_RID_W-1:0] cpl_requester_id = '0;
  logic [      `IPN_REQ_TAG_W-1:0] cpl_tag = '0;
  logic [           `IPN_TC_W-1:0] cpl_tc = '0;
  logic [         `IPN_ATTR_W-1:0] cpl_attr = '0;
  logic [                     1:0] cpl_length = '0;
  logic [                    63:0] cpl_data = '0;
  logic                            cpl_locked = 1'b0;
  logic                            cpl_stamp_en = 1'b0;
  logic [          `IPN_SEQ_W-1:0] cpl_stamp = '0;

  // Read pieces
  logic                            piece_valid = 1'b0;
  wire                             piece_ready;
  logic [         `IPN_ADDR_W-1:0] piece_addr = '0;
  logic [          `IPN_LEN_W-1:0] piece_length = '0;
  logic [           `IPN_BE_W-1:0] piece_first_be = '0;
  logic [           `IPN_BE_W-1:0] piece_last_be = '0;
  logic [          `IPN_TAG_W-1:0] piece_tag = '0;
  logic [           `IPN_TC_W-1:0] piece_tc = '0;
  logic [         `IPN_ATTR_W-1:0] piece_attr = '0;

  // Returned completions and the completion buffer
  logic                            rcpl_valid = 1'b0;
  wire                             rcpl_ready;
  logic [   `IPN_CPL_STATUS_W-1:0] rcpl_status = '0;
  logic [         `IPN_BCNT_W-1:0] rcpl_byte_count = '0;
  logic [        `IPN_LADDR_W-1:0] rcpl_lower_addr = '0;
  logic [          `IPN_RID_W-1:0] rcpl_requester_id = '0;
  logic [      `IPN_REQ_TAG_W-1:0] rcpl_tag = '0;
  logic [           `IPN_TC_W-1:0] rcpl_tc = '0;
  logic [         `IPN_ATTR_W-1:0] rcpl_attr = '0;
  logic [     `IPN_RCPL_LEN_W-1:0] rcpl_length = '0;
  logic [     `IPN_CBUF_ROW_W-1:0] rcpl_row = '0;
  logic [      `IPN_DW_LANE_W-1:0] rcpl_dw = '0;
  logic                            rcpl_poison = 1'b0;
  logic [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits = '0;
  wire                             rcpl_sent;
  wire                             cbuf_rd_en;
  wire  [     `IPN_CBUF_ROW_W-1:0] cbuf_rd_row;

  // MSI-X writes
  logic                            msix_valid = 1'b0;
  wire                             msix_ready;
  logic [         `IPN_ADDR_W-1:0] msix_addr = '0;
  logic [                    31:0] msix_data = '0;

  // Partner and config shadow
  logic [     `IPN_HDR_CRED_W-1:0] ph_limit = '0;
  logic [    `IPN_DATA_CRED_W-1:0] pd_limit = '0;
  logic [     `IPN_HDR_CRED_W-1:0] nph_limit = '0;
  logic [    `IPN_DATA_CRED_W-1:0] npd_limit = '0;
  logic [     `IPN_HDR_CRED_W-1:0] cplh_limit = '0;
  logic [    `IPN_DATA_CRED_W-1:0] cpld_limit = '0;
  logic [   `IPN_CRED_CLASSES-1:0] infinite = '0;
  logic [          `IPN_BUS_W-1:0] cfg_bus = '0;
  logic [       `IPN_DEVICE_W-1:0] cfg_device = '0;
  logic [          `IPN_MPS_W-1:0] cfg_mps = '0;
  logic                            cfg_bme = 1'b1;

  // Arbiter to builder
  wire                             cmd_valid;
  wire                             cmd_ready;
  wire                             cmd_posted;
  wire  [          `IPN_HDR_W-1:0] cmd_header;
  wire                             cmd_header_4dw;
  wire  [                     6:0] cmd_length;
  wire  [                    11:0] cmd_src_dw;
  wire  [                    63:0] cmd_data;
  wire                             cmd_last_piece;
  wire  [                     4:0] cmd_data_credits;
  wire                             cmd_return;
  wire                             cmd_poison;
  wire  [     `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row;
  wire  [      `IPN_DW_LANE_W-1:0] cmd_cbuf_dw;
  wire                             discard_req;
  wire                             builder_idle;
  wire                             refund_valid;
  wire  [                     1:0] refund_ph;
  wire  [                     5:0] refund_pd;

  // TX stream
  wire  [         `IPN_DATA_W-1:0] tx_data;
  wire                             tx_valid;
  wire                             posted_idle;
  logic                            tx_ready = 1'b0;
  wire                             tx_sop;
  wire                             tx_eop;
  wire  [           `IPN_BV_W-1:0] tx_byte_valid;
  wire                             tx_poison;
  wire                             bme_discard;

  // Refused allocations are taken as those of a one-way sender, so they leave no credits
  // in the queue. The overflow groups are checked by the queue's checker in the top-level
  // tests.
  ipn_posted_queue u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingress_rst_n       (ingress_rst_n),
      .egress_rst_n        (egress_rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_sender        (1'b1),
      .alloc_rows          (alloc_rows),
      .alloc_data_credits  (alloc_data_credits),
      .alloc_ok            (alloc_ok),
      .alloc_seq           (alloc_seq),
      .alloc_row           (alloc_row),
      .arrival_count       (arrival_count),
      .pay_wr_valid        (pay_wr_valid),
      .pay_wr_row          (pay_wr_row),
      .pay_wr_data         (pay_wr_data),
      .rec_wr_valid        (rec_wr_valid),
      .rec_wr_seq          (rec_wr_seq),
      .rec_wr_kind         (rec_wr_kind),
      .rec_wr_addr         (rec_wr_addr),
      .rec_wr_length       (rec_wr_length),
      .rec_wr_first_be     (rec_wr_first_be),
      .rec_wr_last_be      (rec_wr_last_be),
      .rec_wr_tc           (rec_wr_tc),
      .rec_wr_attr         (rec_wr_attr),
      .rec_wr_offset       (rec_wr_offset),
      .head_valid          (head_valid),
      .head_seq            (head_seq),
      .head_addr           (head_addr),
      .head_length         (head_length),
      .head_first_be       (head_first_be),
      .head_last_be        (head_last_be),
      .head_tc             (head_tc),
      .head_attr           (head_attr),
      .head_row            (head_row),
      .head_retire         (head_retire),
      .head_discard        (head_discard),
      .head_started        (head_started),
      .flush               (flush),
      .pay_rd_en           (pay_rd_en),
      .pay_rd_row          (pay_rd_row),
      .pay_rd_data         (pay_rd_data),
      .retire_count        (retire_count),
      .release_valid       (release_valid),
      .release_retired     (release_retired),
      .retired_ph          (retired_ph),
      .retired_pd          (retired_pd),
      .quiet_ph            (quiet_ph),
      .quiet_pd            (quiet_pd),
      .discard_valid       (discard_valid),
      .discard_count       (discard_count),
      .discard_cause_egress(discard_cause_egress),
      .doorbell_valid      (doorbell_valid),
      .doorbell_bits       (doorbell_bits),
      .register_valid      (register_valid),
      .register_offset     (register_offset),
      .register_data       (register_data),
      .register_be         (register_be),
      .register_pending    (register_pending),
      .register_walk       (register_walk),
      .records_clear       (records_clear),
      .send_empty          (send_empty)
  );

  ipn_tx_arbiter u_arbiter (
      .clk               (clk),
      .rst_n             (logic_rst_n),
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
      .oneway_sender     (1'b0),
      .cpl_valid         (cpl_valid),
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
      .cpl_stamp_en      (cpl_stamp_en),
      .cpl_stamp         (cpl_stamp),
      .piece_valid       (piece_valid),
      .piece_ready       (piece_ready),
      .piece_addr        (piece_addr),
      .piece_length      (piece_length),
      .piece_first_be    (piece_first_be),
      .piece_last_be     (piece_last_be),
      .piece_tag         (piece_tag),
      .piece_tc          (piece_tc),
      .piece_attr        (piece_attr),
      .rcpl_valid        (rcpl_valid),
      .rcpl_ready        (rcpl_ready),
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
      .msix_ready        (msix_ready),
      .msix_addr         (msix_addr),
      .msix_data         (msix_data),
      .partner_ph_limit  (ph_limit),
      .partner_pd_limit  (pd_limit),
      .partner_nph_limit (nph_limit),
      .partner_npd_limit (npd_limit),
      .partner_cplh_limit(cplh_limit),
      .partner_cpld_limit(cpld_limit),
      .partner_infinite  (infinite),
      .cfg_bus           (cfg_bus),
      .cfg_device        (cfg_device),
      .cfg_mps           (cfg_mps),
      .cfg_bus_master_en (cfg_bme),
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

  ipn_tx_builder u_builder (
      .clk             (clk),
      .rst_n           (logic_rst_n),
      .flush           (flush),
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
      .posted_idle     (posted_idle),
      .refund_valid    (refund_valid),
      .refund_ph       (refund_ph),
      .refund_pd       (refund_pd),
      .pay_rd_en       (pay_rd_en),
      .pay_rd_row      (pay_rd_row),
      .pay_rd_data     (pay_rd_data),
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
      .m_tx_ready      (tx_ready),
      .m_tx_sop        (tx_sop),
      .m_tx_eop        (tx_eop),
      .m_tx_byte_valid (tx_byte_valid),
      .m_tx_poison     (tx_poison)
  );
