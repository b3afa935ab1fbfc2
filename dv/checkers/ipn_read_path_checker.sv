// Assertions of the read path as a whole: outcomes per request and the port handshakes

`include "ipn_defs.vh"

module ipn_read_path_checker (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire cpl_rst_n,

    input wire                   cpl_cfg_bus_master_en,
    input wire                   cpl_cfg_ext_tag_en,
    input wire                   ext_tag,
    input wire [ `IPN_PIECE_W:0] ring_used,
    input wire                   piece_valid,
    input wire                   piece_ready,
    input wire [`IPN_ADDR_W-1:0] piece_addr,
    input wire [ `IPN_LEN_W-1:0] piece_length,
    input wire [  `IPN_BE_W-1:0] piece_first_be,
    input wire [  `IPN_BE_W-1:0] piece_last_be,
    input wire [ `IPN_TAG_W-1:0] piece_tag,

    input wire                               alloc_valid,
    input wire                               alloc_dead,
    input wire                               alloc_first,
    input wire [`IPN_REQ_SERIAL_W-1:0]       alloc_serial,
    input wire [         `IPN_TAG_W-1:0]     alloc_tag,
    input wire                               alloc_tag_valid,
    input wire [       `IPN_PIECE_W:0]       free_pieces,

    input wire                         rcpl_valid,
    input wire                         rcpl_ready,
    input wire [`IPN_CPL_STATUS_W-1:0] rcpl_status,
    input wire                         offer_closes,
    input wire                         close_valid,
    input wire                         head_last,
    input wire                         head_orphan,
    input wire [`IPN_REQ_SERIAL_W-1:0] head_serial,
    input wire                         ring_live,

    input wire                       ev_cpl_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type,
    input wire [  `IPN_REASON_W-1:0] ev_cpl_reason,
    input wire                       ev_cpl_epoch,
    input wire                       ev_timeout_valid,
    input wire                       ev_abort_valid,

    input wire                             np_push_valid,
    input wire                             np_release_valid,
    input wire                             empty,
    input wire [          `IPN_BCNT_W-1:0] rcpl_byte_count,
    input wire [         `IPN_LADDR_W-1:0] rcpl_lower_addr,
    input wire [           `IPN_RID_W-1:0] rcpl_requester_id,
    input wire [       `IPN_REQ_TAG_W-1:0] rcpl_tag,
    input wire [            `IPN_TC_W-1:0] rcpl_tc,
    input wire [          `IPN_ATTR_W-1:0] rcpl_attr,
    input wire [      `IPN_RCPL_LEN_W-1:0] rcpl_length,
    input wire [      `IPN_CBUF_ROW_W-1:0] rcpl_row,
    input wire [       `IPN_DW_LANE_W-1:0] rcpl_dw,
    input wire                             rcpl_poison,
    input wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input wire [           `IPN_HDR_W-1:0] ev_abort_header,
    input wire                             ev_abort_epoch,

    input wire [        `IPN_PIECE_W-1:0] tail_index,
    input wire                            alloc_inherits,
    input wire [         `IPN_PIECES-1:0] mark_hits,
    input wire [    `IPN_REQ_BYTES_W-1:0] piece_received[`IPN_PIECES],
    input wire [        `IPN_PIECE_W-1:0] return_index,
    input wire                            offer_data,
    input wire [    `IPN_REQ_BYTES_W-1:0] offer_end
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // Piece handshake held until issued
  localparam integer PieceW = `IPN_ADDR_W + `IPN_LEN_W + 2 * `IPN_BE_W + `IPN_TAG_W;

  wire [PieceW-1:0] piece_fields = {
    piece_addr, piece_length, piece_first_be, piece_last_be, piece_tag
  };

  // An offered piece is withdrawn when Y's Bus Master Enable or Extended Tag Field Enable
  // clears
  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && piece_valid && !piece_ready |=>
      !req_rst_n || !cpl_rst_n || !cpl_cfg_bus_master_en ||
      !$past(cpl_cfg_bus_master_en) || !$past(cpl_cfg_ext_tag_en) ||
      (piece_valid && $stable(piece_fields)));

  // A piece leaves with a tag of the class that the enable of a cycle before allows, and
  // while fewer pieces are live, dead entries and orphans included, than that class's cap
  localparam integer ShortCap = (`IPN_PIECES_SHORT < `IPN_PIECES) ? `IPN_PIECES_SHORT :
      `IPN_PIECES;

  a_issue_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && piece_valid && piece_ready && !$past(cpl_cfg_ext_tag_en) |->
      !ext_tag && (int'(piece_tag) < `IPN_TAGS_SHORT));
  a_issue_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && piece_ready |-> int'(ring_used) < (ext_tag ? `IPN_PIECES : ShortCap));
  a_piece_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && piece_ready |-> alloc_valid && !alloc_dead && alloc_tag_valid &&
      (piece_tag == alloc_tag));
  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_pieces != 0);

  // No completion leaves without a live tracker entry
  a_return_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rcpl_valid |-> ring_live);

  // Every request gets exactly one outcome, unless a reset of X made it an orphan
  wire accept = rcpl_valid && rcpl_ready;
  wire outcome = accept && ((rcpl_status != `IPN_CPL_SC) || (offer_closes && head_last));
  reg [(1<<`IPN_REQ_SERIAL_W)-1:0] outcome_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      outcome_seen_reg <= '0;
    end else begin
      if (outcome) outcome_seen_reg[head_serial] <= 1'b1;
      if (alloc_valid && alloc_first) outcome_seen_reg[alloc_serial] <= 1'b0;
    end
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) outcome |-> !outcome_seen_reg[head_serial]);
  a_outcome_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && head_last && !outcome |-> outcome_seen_reg[head_serial] || head_orphan);

  // Quiet once empty with no read pushed
  reg push_past_reg;

  always @(posedge clk) push_past_reg <= np_push_valid;

  wire quiet = empty && !np_push_valid && !push_past_reg;

  a_empty_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet |-> !piece_valid && !rcpl_valid && !np_release_valid && !ev_abort_valid &&
      !ev_timeout_valid);
  a_empty_stays :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |=> empty);
  a_empty_fields_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && quiet |=>
      $stable({rcpl_status, rcpl_byte_count, rcpl_lower_addr, rcpl_requester_id,
                         rcpl_tag, rcpl_tc, rcpl_attr, rcpl_length, rcpl_row, rcpl_dw,
                         rcpl_poison, rcpl_data_credits, ev_abort_header, ev_abort_epoch}));
  a_empty_cpl_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet |=> !ev_cpl_valid || ((ev_cpl_err_type == `IPN_ERR_UNEXPECTED_CPL) &&
      (ev_cpl_reason == `IPN_REASON_UNEXPECTED_CPL) && !ev_cpl_epoch));

  // A request that ended early returns no byte beyond what had arrived in order when it
  // ended. Each piece keeps the bytes it had received at the end mark, and a piece issued
  // after its request ended keeps none.
  reg [`IPN_PIECES-1:0] end_seen_reg;
  reg [`IPN_REQ_BYTES_W-1:0] end_received_reg[`IPN_PIECES];
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_seen_reg <= '0;
    end else begin
      for (p = 0; p < `IPN_PIECES; p = p + 1) begin
        if (mark_hits[p] && !end_seen_reg[p]) begin
          end_seen_reg[p]     <= 1'b1;
          end_received_reg[p] <= piece_received[p];
        end
      end
      if (alloc_valid) begin
        end_seen_reg[tail_index]     <= alloc_inherits;
        end_received_reg[tail_index] <= '0;
      end
    end
  end

  a_returned_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_data && end_seen_reg[return_index] |-> offer_end <= end_received_reg[return_index]);

  // Events are pulses of one cycle each at most per stream, so nothing is checked on them
  // beyond their reset value
  a_events_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ev_cpl_valid && !ev_timeout_valid && !ev_abort_valid);

endmodule

bind ipn_read_path ipn_read_path_checker u_checker (
    .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
    .cpl_cfg_ext_tag_en(cpl_cfg_ext_tag_en),
    .ext_tag         (u_splitter.ext_tag_reg),
    .ring_used       (u_tracker.u_ring.tail_reg - u_tracker.u_ring.retire_reg),
    .clk             (clk),
    .rst_n           (rst_n),
    .req_rst_n       (req_rst_n),
    .cpl_rst_n       (cpl_rst_n),
    .piece_valid     (piece_valid),
    .piece_ready     (piece_ready),
    .piece_addr      (piece_addr),
    .piece_length    (piece_length),
    .piece_first_be  (piece_first_be),
    .piece_last_be   (piece_last_be),
    .piece_tag       (piece_tag),
    .alloc_valid     (alloc_valid),
    .alloc_dead      (alloc_dead),
    .alloc_first     (alloc_first),
    .alloc_serial    (alloc_serial),
    .alloc_tag       (alloc_tag),
    .alloc_tag_valid (alloc_tag_valid),
    .free_pieces     (free_pieces),
    .rcpl_valid      (rcpl_valid),
    .rcpl_ready      (rcpl_ready),
    .rcpl_status     (rcpl_status),
    .offer_closes    (u_return.offer_closes_reg),
    .close_valid     (close_valid),
    .head_last       (ret_last),
    .head_orphan     (ret_orphan),
    .head_serial     (ret_serial),
    .ring_live       (u_tracker.u_ring.return_reg != u_tracker.u_ring.tail_reg),
    .ev_cpl_valid    (ev_cpl_valid),
    .ev_cpl_err_type (ev_cpl_err_type),
    .ev_cpl_reason   (ev_cpl_reason),
    .ev_cpl_epoch    (ev_cpl_epoch),
    .ev_timeout_valid(ev_timeout_valid),
    .ev_abort_valid  (ev_abort_valid),
    .np_push_valid   (np_push_valid),
    .np_release_valid(np_release_valid),
    .empty           (empty),
    .rcpl_byte_count (rcpl_byte_count),
    .rcpl_lower_addr (rcpl_lower_addr),
    .rcpl_requester_id(rcpl_requester_id),
    .rcpl_tag        (rcpl_tag),
    .rcpl_tc         (rcpl_tc),
    .rcpl_attr       (rcpl_attr),
    .rcpl_length     (rcpl_length),
    .rcpl_row        (rcpl_row),
    .rcpl_dw         (rcpl_dw),
    .rcpl_poison     (rcpl_poison),
    .rcpl_data_credits(rcpl_data_credits),
    .ev_abort_header (ev_abort_header),
    .ev_abort_epoch  (ev_abort_epoch),
    .tail_index      (u_tracker.tail_index),
    .alloc_inherits  (u_tracker.alloc_inherits),
    .mark_hits       (u_tracker.u_table.mark_hits),
    .piece_received  (u_tracker.u_table.received_reg),
    .return_index    (u_tracker.return_index),
    .offer_data      (u_return.offer_data),
    .offer_end       (u_return.end_consumed)
);
