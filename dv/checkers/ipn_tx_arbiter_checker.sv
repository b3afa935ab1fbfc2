// Assertions of the egress arbiter

`include "ipn_defs.vh"

module ipn_tx_arbiter_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire [                      4:0] request,
    input wire [                      4:0] grant,
    input wire                             cmd_valid,
    input wire                             cmd_ready,
    input wire                             posted_issue,
    input wire                             cpl_issue,
    input wire                             piece_issue,
    input wire                             return_issue,
    input wire                             msix_issue,
    input wire                             discard_issue,
    input wire                             builder_idle,
    input wire                             head_valid,
    input wire                             flush,
    input wire                             write_wait,
    input wire                             posted_cand,
    input wire                             cpl_valid,
    input wire                             cpl_ready,
    input wire                             cpl_stamp_en,
    input wire [           `IPN_SEQ_W-1:0] cpl_stamp,
    input wire [           `IPN_SEQ_W-1:0] retire_count,
    input wire [           `IPN_SEQ_W-1:0] arrival_count,
    input wire                             oneway_sender,
    input wire                             cpl_cand,
    input wire                             piece_valid,
    input wire                             piece_ready,
    input wire [          `IPN_ADDR_W-1:0] piece_addr,
    input wire [           `IPN_LEN_W-1:0] piece_length,
    input wire [            `IPN_BE_W-1:0] piece_first_be,
    input wire [            `IPN_BE_W-1:0] piece_last_be,
    input wire [           `IPN_TAG_W-1:0] piece_tag,
    input wire [            `IPN_TC_W-1:0] piece_tc,
    input wire [          `IPN_ATTR_W-1:0] piece_attr,
    input wire                             rcpl_valid,
    input wire                             rcpl_ready,
    input wire [`IPN_CPL_STATUS_W-1:0]     rcpl_status,
    input wire [      `IPN_BCNT_W-1:0]     rcpl_byte_count,
    input wire [     `IPN_LADDR_W-1:0]     rcpl_lower_addr,
    input wire [       `IPN_RID_W-1:0]     rcpl_requester_id,
    input wire [   `IPN_REQ_TAG_W-1:0]     rcpl_tag,
    input wire [        `IPN_TC_W-1:0]     rcpl_tc,
    input wire [      `IPN_ATTR_W-1:0]     rcpl_attr,
    input wire [  `IPN_RCPL_LEN_W-1:0]     rcpl_length,
    input wire [  `IPN_CBUF_ROW_W-1:0]     rcpl_row,
    input wire [   `IPN_DW_LANE_W-1:0]     rcpl_dw,
    input wire                             rcpl_poison,
    input wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input wire                             msix_valid,
    input wire                             msix_ready,
    input wire [          `IPN_ADDR_W-1:0] msix_addr,
    input wire [                     31:0] msix_data,
    input wire [    `IPN_CRED_CLASSES-1:0] partner_infinite,
    input wire [      `IPN_HDR_CRED_W-1:0] partner_ph_limit,
    input wire [     `IPN_DATA_CRED_W-1:0] partner_pd_limit,
    input wire [      `IPN_HDR_CRED_W-1:0] partner_nph_limit,
    input wire [     `IPN_DATA_CRED_W-1:0] partner_npd_limit,
    input wire [      `IPN_HDR_CRED_W-1:0] partner_cplh_limit,
    input wire [     `IPN_DATA_CRED_W-1:0] partner_cpld_limit,
    input wire                             refund_valid,
    input wire [                      1:0] refund_ph,
    input wire [                      5:0] refund_pd,
    input wire                             cfg_bus_master_en,
    input wire [                      6:0] cmd_length,
    input wire [                      4:0] cmd_data_credits
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // Credits taken, counted here from the issues alone
  reg [ `IPN_HDR_CRED_W-1:0] ph_taken_reg;
  reg [`IPN_DATA_CRED_W-1:0] pd_taken_reg;
  reg [ `IPN_HDR_CRED_W-1:0] nph_taken_reg;
  reg [ `IPN_HDR_CRED_W-1:0] cplh_taken_reg;
  reg [`IPN_DATA_CRED_W-1:0] cpld_taken_reg;

  // Returned completions accepted and not yet issued to the builder, which counts them
  // from there until rcpl_sent
  reg [2:0] returns_queued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      returns_queued_reg <= 3'd0;
    end else begin
      returns_queued_reg <= returns_queued_reg + {2'd0, rcpl_valid && rcpl_ready} -
          {2'd0, return_issue};
    end
  end

  wire posted_class = posted_issue || msix_issue;
  wire cpl_class = cpl_issue || return_issue;
  wire [`IPN_DATA_CRED_W-1:0] data_need = {11'd0, cmd_data_credits};

  always @(posedge clk) begin
    if (!rst_n) begin
      ph_taken_reg   <= 0;
      pd_taken_reg   <= 0;
      nph_taken_reg  <= 0;
      cplh_taken_reg <= 0;
      cpld_taken_reg <= 0;
    end else begin
      ph_taken_reg <= ph_taken_reg + {11'd0, posted_class} -
          (refund_valid ? {10'd0, refund_ph} : 12'd0);
      pd_taken_reg <= pd_taken_reg + (posted_class ? data_need : 16'd0) -
          (refund_valid ? {10'd0, refund_pd} : 16'd0);
      nph_taken_reg <= nph_taken_reg + {11'd0, piece_issue};
      cplh_taken_reg <= cplh_taken_reg + {11'd0, cpl_class};
      cpld_taken_reg <= cpld_taken_reg + (cpl_class ? data_need : 16'd0);
    end
  end

  wire [ `IPN_HDR_CRED_W-1:0] ph_margin = partner_ph_limit - (ph_taken_reg + 12'd1);
  wire [`IPN_DATA_CRED_W-1:0] pd_margin = partner_pd_limit - (pd_taken_reg + data_need);
  wire [ `IPN_HDR_CRED_W-1:0] nph_margin = partner_nph_limit - (nph_taken_reg + 12'd1);
  wire [ `IPN_HDR_CRED_W-1:0] cplh_margin = partner_cplh_limit - (cplh_taken_reg + 12'd1);
  wire [`IPN_DATA_CRED_W-1:0] cpld_margin = partner_cpld_limit - (cpld_taken_reg + data_need);
  wire [`IPN_SEQ_W-1:0] stamp_distance = cpl_stamp - retire_count;
  wire [`IPN_SEQ_W-1:0] queued_distance = arrival_count - retire_count;

  // One TLP at a time
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == 0);
  a_valid_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> (grant != 0));
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({posted_issue, cpl_issue, piece_issue, return_issue, msix_issue}));
  a_issue_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (posted_issue || cpl_issue || piece_issue || return_issue || msix_issue) |-> cmd_ready);

  // Credits never overdrawn
  a_posted_header_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_class && !partner_infinite[`IPN_CRED_PH] |-> ph_margin <= 12'h800);
  a_posted_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_class && !partner_infinite[`IPN_CRED_PD] |-> pd_margin <= 16'h8000);
  a_msix_data_need :
  assert property (@(posedge clk) disable iff (!rst_n) msix_issue |-> cmd_data_credits == 5'd1);
  a_np_header_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_issue && !partner_infinite[`IPN_CRED_NPH] |-> nph_margin <= 12'h800);
  a_np_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_issue && !partner_infinite[`IPN_CRED_NPD] |-> partner_npd_limit <= 16'h8000);
  a_cpl_header_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_class && !partner_infinite[`IPN_CRED_CPLH] |-> cplh_margin <= 12'h800);
  a_cpl_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_class && !partner_infinite[`IPN_CRED_CPLD] |-> cpld_margin <= 16'h8000);
  a_return_data_need :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_issue |-> cmd_data_credits == 5'((32'(cmd_length) * 4 + 15) / 16));

  // Posted pieces only from a live head, never while waiting for the retirement
  a_posted_from_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_issue |-> head_valid && !flush && !write_wait);
  a_discard_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_issue |-> builder_idle && head_valid && !flush && !posted_issue);

  // A queue that offers no head leaves no candidate behind it. The one-way sender's
  // queue holds only skip markers, so nothing of it reaches the builder.
  a_quiet_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |=> !posted_cand);
  a_quiet_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      !head_valid |-> !grant[0] && !discard_issue);

  // Local completions
  a_cpl_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ready |-> cpl_valid);
  a_cpl_stamp_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && cpl_issue && cpl_stamp_en && !$past(oneway_sender) |->
      (stamp_distance == 0) || (stamp_distance > queued_distance));

  // The one-way sender's local completions never wait for the queue toward it
  a_sender_ignores_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      oneway_sender && cpl_valid && !cpl_ready |=> cpl_cand);

  // Handshakes of the new sources: ready only with valid for pieces, and every producer
  // holds valid and its fields until ready. A piece may also be withdrawn while the port
  // it was read on is in reset, which this port cannot see, so only its fields are held.
  a_piece_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) piece_ready |-> piece_valid);
  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && piece_valid && !piece_ready ##1 piece_valid |-> $stable(piece_addr) &&
      $stable(piece_length) && $stable(piece_first_be) && $stable(piece_last_be) &&
      $stable(piece_tag) && $stable(piece_tc) && $stable(piece_attr));
  a_return_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && rcpl_valid && !rcpl_ready |=> rcpl_valid && $stable(rcpl_status) &&
      $stable(rcpl_byte_count) && $stable(rcpl_lower_addr) && $stable(rcpl_requester_id) &&
      $stable(rcpl_tag) && $stable(rcpl_tc) && $stable(rcpl_attr) && $stable(rcpl_length) &&
      $stable(rcpl_row) && $stable(rcpl_dw) && $stable(rcpl_poison) &&
      $stable(rcpl_data_credits));
  a_msix_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && msix_valid && !msix_ready |=>
      msix_valid && $stable(msix_addr) && $stable(msix_data));
  // No request leaves while Bus Master Enable is clear (it is sampled a cycle ahead)
  a_piece_bus_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_issue |-> $past(cfg_bus_master_en) && $past(rst_n));
  a_msix_bus_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_issue |-> $past(cfg_bus_master_en) && $past(rst_n));

  a_return_issue_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) return_issue |-> returns_queued_reg != 0);
  a_return_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) returns_queued_reg <= 3'd3);
  a_return_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) returns_queued_reg == 3'd3 |-> !rcpl_ready);
  a_return_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcpl_valid |-> rcpl_data_credits == 5'((32'(rcpl_length) * 4 + 15) / 16));

endmodule

bind ipn_tx_arbiter ipn_tx_arbiter_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .request           (request),
    .grant             (grant),
    .cmd_valid         (cmd_valid),
    .cmd_ready         (cmd_ready),
    .posted_issue      (posted_issue),
    .cpl_issue         (cpl_issue),
    .piece_issue       (piece_issue),
    .return_issue      (return_issue),
    .msix_issue        (msix_issue),
    .discard_issue     (discard_issue),
    .builder_idle      (builder_idle),
    .head_valid        (head_valid),
    .flush             (flush),
    .write_wait        (write_wait_reg),
    .posted_cand       (posted_cand_reg),
    .cpl_valid         (cpl_valid),
    .cpl_ready         (cpl_ready),
    .cpl_stamp_en      (cpl_stamp_en),
    .cpl_stamp         (cpl_stamp),
    .retire_count      (retire_count),
    .arrival_count     (arrival_count),
    .oneway_sender     (oneway_sender),
    .cpl_cand          (cpl_cand_reg),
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
    .partner_infinite  (partner_infinite),
    .partner_ph_limit  (partner_ph_limit),
    .partner_pd_limit  (partner_pd_limit),
    .partner_nph_limit (partner_nph_limit),
    .partner_npd_limit (partner_npd_limit),
    .partner_cplh_limit(partner_cplh_limit),
    .partner_cpld_limit(partner_cpld_limit),
    .refund_valid      (refund_valid),
    .refund_ph         (refund_ph),
    .refund_pd         (refund_pd),
    .cfg_bus_master_en (cfg_bus_master_en),
    .cmd_length        (cmd_length),
    .cmd_data_credits  (cmd_data_credits)
);
