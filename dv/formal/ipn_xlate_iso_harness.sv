// Translator of the sender on two copies: in one-way mode its decisions toward the sender's
// own units depend on nothing from the receiver's side

`include "ipn_defs.vh"

module ipn_xlate_iso_harness #(
    // 0: host, 1: secure
    parameter integer SIDE = 0
) (
    input wire clk,
    input wire rst_n,

    // Sender's side, shared by both copies
    input wire req_valid,
    input wire req_posted,
    input wire [`IPN_KIND_W-1:0] req_kind,
    input wire [`IPN_HDR_W-1:0] req_header,
    input wire [`IPN_ADDR_W-1:0] req_addr,
    input wire [`IPN_LEN_W-1:0] req_length,
    input wire [`IPN_BE_W-1:0] req_first_be,
    input wire [`IPN_BE_W-1:0] req_last_be,
    input wire [`IPN_RID_W-1:0] req_requester_id,
    input wire [`IPN_REQ_TAG_W-1:0] req_tag,
    input wire [`IPN_TC_W-1:0] req_tc,
    input wire [`IPN_ATTR_W-1:0] req_attr,
    input wire [1:0] req_at,
    input wire [`IPN_BAR_HIT_W-1:0] req_bar_hit,
    input wire [63:0] req_immediate,
    input wire req_poisoned,
    input wire req_malformed,
    input wire req_np_overflow,
    input wire req_sender,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits,
    input wire live_epoch,
    input wire [1:0] dwin_enable,
    input wire [1:0] dwin_allow_posted,
    input wire [1:0] dwin_allow_np,
    input wire [2*`IPN_WIN_SIZE_W-1:0] dwin_size,
    input wire [2*`IPN_ADDR_W-1:0] dwin_target,
    input wire [1:0] lwin_enable,
    input wire [1:0] lwin_allow_posted,
    input wire [1:0] lwin_allow_np,
    input wire [2*`IPN_WIN_SIZE_W-1:0] lwin_size,
    input wire [1:0] oneway_enable,
    input wire [1:0] oneway_dir,
    input wire [2*`IPN_SECURE_RANGES-1:0] secure_range_enable,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit,
    input wire lock,
    input wire posted_filter,
    input wire peer_posted_filter,
    input wire seg_lookup_valid,
    input wire [`IPN_SEG_TARGET_W-1:0] seg_lookup_target,
    input wire [`IPN_ADDR_W-1:0] cfg_bar2_base,
    input wire [`IPN_ADDR_W-1:0] cfg_bar4_base,

    // Receiver's side, one set per copy
    input wire req_has_entry_a,
    input wire req_sender_full_a,
    input wire [`IPN_SEQ_W-1:0] req_seq_a,
    input wire [`IPN_SEQ_W-1:0] req_stamp_a,
    input wire containment_a,
    input wire records_clear_a,
    input wire dest_in_reset_a,
    input wire dest_bus_master_en_a,
    input wire req_has_entry_b,
    input wire req_sender_full_b,
    input wire [`IPN_SEQ_W-1:0] req_seq_b,
    input wire [`IPN_SEQ_W-1:0] req_stamp_b,
    input wire containment_b,
    input wire records_clear_b,
    input wire dest_in_reset_b,
    input wire dest_bus_master_en_b
);

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire mode_live = oneway_enable[live_epoch] && (oneway_dir[live_epoch] == SIDE[0]);

  // The mode goes live once and stays. Before it the receiver's inputs are the same in
  // both copies.
  reg  live_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else if (mode_live) begin
      live_reg <= 1'b1;
    end
  end

  // The commit that enters the mode holds non-posted requests to the windows from its check
  // until a cycle after the flip, so none is in the pipeline when the mode goes live
  always @* begin
    if (req_valid && !req_posted) begin
      assume (mode_live);
    end
  end

  // A posted record of the sender without an entry is marked sender-full in each copy, and
  // one whose start beat came before the mode was marked alike in both. The parser marks a
  // record sender-full only when it started as the live sender.
  always @* begin
    if (req_sender_full_a || req_sender_full_b) begin
      assume (req_sender);
    end
    if (req_valid && req_posted) begin
      assume (((req_has_entry_a == req_has_entry_b) && (req_sender_full_a == req_sender_full_b)) ||
              ((req_sender_full_a == !req_has_entry_a) && (req_sender_full_b == !req_has_entry_b)));
    end
  end

  always @* begin
    if (live_reg) begin
      assume (mode_live);
    end
    if (!(rst_n && mode_live)) begin
      assume (req_has_entry_a == req_has_entry_b &&
              req_sender_full_a == req_sender_full_b &&
              req_seq_a == req_seq_b &&
              req_stamp_a == req_stamp_b &&
              containment_a == containment_b &&
              records_clear_a == records_clear_b &&
              dest_in_reset_a == dest_in_reset_b &&
              dest_bus_master_en_a == dest_bus_master_en_b);
    end
  end

  wire seg_lookup_en_a;
  wire [`IPN_SEG_ADDR_W-1:0] seg_lookup_addr_a;
  wire rec_wr_valid_a;
  wire [`IPN_SEQ_W-1:0] rec_wr_seq_a;
  wire [`IPN_PREC_KIND_W-1:0] rec_wr_kind_a;
  wire [`IPN_ADDR_W-1:0] rec_wr_addr_a;
  wire [`IPN_LEN_W-1:0] rec_wr_length_a;
  wire [`IPN_BE_W-1:0] rec_wr_first_be_a;
  wire [`IPN_BE_W-1:0] rec_wr_last_be_a;
  wire [`IPN_TC_W-1:0] rec_wr_tc_a;
  wire [`IPN_ATTR_W-1:0] rec_wr_attr_a;
  wire reg_wr_valid_a;
  wire [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset_a;
  wire [63:0] reg_wr_data_a;
  wire [7:0] reg_wr_be_a;
  wire np_valid_a;
  wire [`IPN_NP_ACTION_W-1:0] np_action_a;
  wire [`IPN_KIND_W-1:0] np_kind_a;
  wire [`IPN_RID_W-1:0] np_requester_id_a;
  wire [`IPN_REQ_TAG_W-1:0] np_tag_a;
  wire [`IPN_TC_W-1:0] np_tc_a;
  wire [`IPN_ATTR_W-1:0] np_attr_a;
  wire [`IPN_LEN_W-1:0] np_length_a;
  wire [`IPN_BE_W-1:0] np_first_be_a;
  wire [`IPN_BE_W-1:0] np_last_be_a;
  wire [`IPN_ADDR_W-1:0] np_addr_a;
  wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits_a;
  wire [`IPN_SEQ_W-1:0] np_stamp_a;
  wire np_window_a;
  wire np_epoch_a;
  wire ev_valid_a;
  wire [`IPN_ERR_TYPE_W-1:0] ev_err_type_a;
  wire [`IPN_REASON_W-1:0] ev_reason_a;
  wire ev_posted_a;
  wire ev_forwarded_a;
  wire [`IPN_HDR_W-1:0] ev_header_a;
  wire ev_epoch_a;
  wire seg_lookup_en_b;
  wire [`IPN_SEG_ADDR_W-1:0] seg_lookup_addr_b;
  wire rec_wr_valid_b;
  wire [`IPN_SEQ_W-1:0] rec_wr_seq_b;
  wire [`IPN_PREC_KIND_W-1:0] rec_wr_kind_b;
  wire [`IPN_ADDR_W-1:0] rec_wr_addr_b;
  wire [`IPN_LEN_W-1:0] rec_wr_length_b;
  wire [`IPN_BE_W-1:0] rec_wr_first_be_b;
  wire [`IPN_BE_W-1:0] rec_wr_last_be_b;
  wire [`IPN_TC_W-1:0] rec_wr_tc_b;
  wire [`IPN_ATTR_W-1:0] rec_wr_attr_b;
  wire reg_wr_valid_b;
  wire [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset_b;
  wire [63:0] reg_wr_data_b;
  wire [7:0] reg_wr_be_b;
  wire np_valid_b;
  wire [`IPN_NP_ACTION_W-1:0] np_action_b;
  wire [`IPN_KIND_W-1:0] np_kind_b;
  wire [`IPN_RID_W-1:0] np_requester_id_b;
  wire [`IPN_REQ_TAG_W-1:0] np_tag_b;
  wire [`IPN_TC_W-1:0] np_tc_b;
  wire [`IPN_ATTR_W-1:0] np_attr_b;
  wire [`IPN_LEN_W-1:0] np_length_b;
  wire [`IPN_BE_W-1:0] np_first_be_b;
  wire [`IPN_BE_W-1:0] np_last_be_b;
  wire [`IPN_ADDR_W-1:0] np_addr_b;
  wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits_b;
  wire [`IPN_SEQ_W-1:0] np_stamp_b;
  wire np_window_b;
  wire np_epoch_b;
  wire ev_valid_b;
  wire [`IPN_ERR_TYPE_W-1:0] ev_err_type_b;
  wire [`IPN_REASON_W-1:0] ev_reason_b;
  wire ev_posted_b;
  wire ev_forwarded_b;
  wire [`IPN_HDR_W-1:0] ev_header_b;
  wire ev_epoch_b;

  always @(posedge clk) begin
    if (rst_n && mode_live) begin
      a_decision_isolated :
      assert ((reg_wr_valid_a == reg_wr_valid_b) &&
          (!reg_wr_valid_a || ((reg_wr_offset_a == reg_wr_offset_b) && (reg_wr_data_a == reg_wr_data_b) && (reg_wr_be_a == reg_wr_be_b))) &&
          (np_valid_a == np_valid_b) &&
          (!np_valid_a || ((np_action_a == np_action_b) && (np_kind_a == np_kind_b) && (np_requester_id_a == np_requester_id_b) && (np_tag_a == np_tag_b) && (np_tc_a == np_tc_b) && (np_attr_a == np_attr_b) && (np_length_a == np_length_b) && (np_first_be_a == np_first_be_b) && (np_last_be_a == np_last_be_b) && (np_addr_a == np_addr_b) && (np_data_credits_a == np_data_credits_b) && (np_window_a == np_window_b) && (np_epoch_a == np_epoch_b))) &&
          (ev_valid_a == ev_valid_b) &&
          (!ev_valid_a || ((ev_err_type_a == ev_err_type_b) && (ev_posted_a == ev_posted_b) && (ev_header_a == ev_header_b) && (ev_epoch_a == ev_epoch_b))) &&
          (seg_lookup_en_a == seg_lookup_en_b) &&
          (!seg_lookup_en_a || ((seg_lookup_addr_a == seg_lookup_addr_b))));
    end
  end

  ipn_xlate #(
      .SIDE(SIDE)
  ) a (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_posted(req_posted),
      .req_kind(req_kind),
      .req_header(req_header),
      .req_addr(req_addr),
      .req_length(req_length),
      .req_first_be(req_first_be),
      .req_last_be(req_last_be),
      .req_requester_id(req_requester_id),
      .req_tag(req_tag),
      .req_tc(req_tc),
      .req_attr(req_attr),
      .req_at(req_at),
      .req_bar_hit(req_bar_hit),
      .req_immediate(req_immediate),
      .req_poisoned(req_poisoned),
      .req_malformed(req_malformed),
      .req_np_overflow(req_np_overflow),
      .req_has_entry(req_has_entry_a),
      .req_sender_full(req_sender_full_a),
      .req_sender(req_sender),
      .req_seq(req_seq_a),
      .req_stamp(req_stamp_a),
      .req_data_credits(req_data_credits),
      .live_epoch(live_epoch),
      .dwin_enable(dwin_enable),
      .dwin_allow_posted(dwin_allow_posted),
      .dwin_allow_np(dwin_allow_np),
      .dwin_size(dwin_size),
      .dwin_target(dwin_target),
      .lwin_enable(lwin_enable),
      .lwin_allow_posted(lwin_allow_posted),
      .lwin_allow_np(lwin_allow_np),
      .lwin_size(lwin_size),
      .oneway_enable(oneway_enable),
      .oneway_dir(oneway_dir),
      .secure_range_enable(secure_range_enable),
      .secure_range_base(secure_range_base),
      .secure_range_limit(secure_range_limit),
      .lock(lock),
      .containment(containment_a),
      .posted_filter(posted_filter),
      .peer_posted_filter(peer_posted_filter),
      .records_clear(records_clear_a),
      .bar0_write_pending(),
      .seg_lookup_en(seg_lookup_en_a),
      .seg_lookup_addr(seg_lookup_addr_a),
      .seg_lookup_valid(seg_lookup_valid),
      .seg_lookup_target(seg_lookup_target),
      .cfg_bar2_base(cfg_bar2_base),
      .cfg_bar4_base(cfg_bar4_base),
      .dest_in_reset(dest_in_reset_a),
      .dest_bus_master_en(dest_bus_master_en_a),
      .rec_wr_valid(rec_wr_valid_a),
      .rec_wr_seq(rec_wr_seq_a),
      .rec_wr_kind(rec_wr_kind_a),
      .rec_wr_addr(rec_wr_addr_a),
      .rec_wr_length(rec_wr_length_a),
      .rec_wr_first_be(rec_wr_first_be_a),
      .rec_wr_last_be(rec_wr_last_be_a),
      .rec_wr_tc(rec_wr_tc_a),
      .rec_wr_attr(rec_wr_attr_a),
      .rec_wr_offset(),
      .reg_wr_valid(reg_wr_valid_a),
      .reg_wr_offset(reg_wr_offset_a),
      .reg_wr_data(reg_wr_data_a),
      .reg_wr_be(reg_wr_be_a),
      .np_valid(np_valid_a),
      .np_action(np_action_a),
      .np_kind(np_kind_a),
      .np_requester_id(np_requester_id_a),
      .np_tag(np_tag_a),
      .np_tc(np_tc_a),
      .np_attr(np_attr_a),
      .np_length(np_length_a),
      .np_first_be(np_first_be_a),
      .np_last_be(np_last_be_a),
      .np_addr(np_addr_a),
      .np_data_credits(np_data_credits_a),
      .np_stamp(np_stamp_a),
      .np_window(np_window_a),
      .np_epoch(np_epoch_a),
      .ev_valid(ev_valid_a),
      .ev_err_type(ev_err_type_a),
      .ev_reason(ev_reason_a),
      .ev_posted(ev_posted_a),
      .ev_forwarded(ev_forwarded_a),
      .ev_header(ev_header_a),
      .ev_epoch(ev_epoch_a)
  );

  ipn_xlate #(
      .SIDE(SIDE)
  ) b (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_posted(req_posted),
      .req_kind(req_kind),
      .req_header(req_header),
      .req_addr(req_addr),
      .req_length(req_length),
      .req_first_be(req_first_be),
      .req_last_be(req_last_be),
      .req_requester_id(req_requester_id),
      .req_tag(req_tag),
      .req_tc(req_tc),
      .req_attr(req_attr),
      .req_at(req_at),
      .req_bar_hit(req_bar_hit),
      .req_immediate(req_immediate),
      .req_poisoned(req_poisoned),
      .req_malformed(req_malformed),
      .req_np_overflow(req_np_overflow),
      .req_has_entry(req_has_entry_b),
      .req_sender_full(req_sender_full_b),
      .req_sender(req_sender),
      .req_seq(req_seq_b),
      .req_stamp(req_stamp_b),
      .req_data_credits(req_data_credits),
      .live_epoch(live_epoch),
      .dwin_enable(dwin_enable),
      .dwin_allow_posted(dwin_allow_posted),
      .dwin_allow_np(dwin_allow_np),
      .dwin_size(dwin_size),
      .dwin_target(dwin_target),
      .lwin_enable(lwin_enable),
      .lwin_allow_posted(lwin_allow_posted),
      .lwin_allow_np(lwin_allow_np),
      .lwin_size(lwin_size),
      .oneway_enable(oneway_enable),
      .oneway_dir(oneway_dir),
      .secure_range_enable(secure_range_enable),
      .secure_range_base(secure_range_base),
      .secure_range_limit(secure_range_limit),
      .lock(lock),
      .containment(containment_b),
      .posted_filter(posted_filter),
      .peer_posted_filter(peer_posted_filter),
      .records_clear(records_clear_b),
      .bar0_write_pending(),
      .seg_lookup_en(seg_lookup_en_b),
      .seg_lookup_addr(seg_lookup_addr_b),
      .seg_lookup_valid(seg_lookup_valid),
      .seg_lookup_target(seg_lookup_target),
      .cfg_bar2_base(cfg_bar2_base),
      .cfg_bar4_base(cfg_bar4_base),
      .dest_in_reset(dest_in_reset_b),
      .dest_bus_master_en(dest_bus_master_en_b),
      .rec_wr_valid(rec_wr_valid_b),
      .rec_wr_seq(rec_wr_seq_b),
      .rec_wr_kind(rec_wr_kind_b),
      .rec_wr_addr(rec_wr_addr_b),
      .rec_wr_length(rec_wr_length_b),
      .rec_wr_first_be(rec_wr_first_be_b),
      .rec_wr_last_be(rec_wr_last_be_b),
      .rec_wr_tc(rec_wr_tc_b),
      .rec_wr_attr(rec_wr_attr_b),
      .rec_wr_offset(),
      .reg_wr_valid(reg_wr_valid_b),
      .reg_wr_offset(reg_wr_offset_b),
      .reg_wr_data(reg_wr_data_b),
      .reg_wr_be(reg_wr_be_b),
      .np_valid(np_valid_b),
      .np_action(np_action_b),
      .np_kind(np_kind_b),
      .np_requester_id(np_requester_id_b),
      .np_tag(np_tag_b),
      .np_tc(np_tc_b),
      .np_attr(np_attr_b),
      .np_length(np_length_b),
      .np_first_be(np_first_be_b),
      .np_last_be(np_last_be_b),
      .np_addr(np_addr_b),
      .np_data_credits(np_data_credits_b),
      .np_stamp(np_stamp_b),
      .np_window(np_window_b),
      .np_epoch(np_epoch_b),
      .ev_valid(ev_valid_b),
      .ev_err_type(ev_err_type_b),
      .ev_reason(ev_reason_b),
      .ev_posted(ev_posted_b),
      .ev_forwarded(ev_forwarded_b),
      .ev_header(ev_header_b),
      .ev_epoch(ev_epoch_b)
  );

endmodule
