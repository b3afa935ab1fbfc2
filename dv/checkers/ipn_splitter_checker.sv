// Assertions for ipn_splitter

`include "ipn_defs.vh"

module ipn_splitter_checker (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 req_rst_n,
    input logic                                 cpl_rst_n,
    input logic                                 head_valid,
    input logic                                 head_pop,
    input logic [               `IPN_SEQ_W-1:0] fwd_retire_count,
    input logic [               `IPN_SEQ_W-1:0] fwd_arrival_count,
    input logic [              `IPN_MRRS_W-1:0] mrrs_reg,
    input logic                                 piece_valid,
    input logic                                 piece_ready,
    input logic [              `IPN_ADDR_W-1:0] piece_addr,
    input logic [               `IPN_LEN_W-1:0] piece_length,
    input logic [                `IPN_BE_W-1:0] piece_first_be,
    input logic [                `IPN_BE_W-1:0] piece_last_be,
    input logic [               `IPN_TAG_W-1:0] piece_tag,
    input logic [                `IPN_TC_W-1:0] piece_tc,
    input logic [              `IPN_ATTR_W-1:0] piece_attr,
    input logic                                 alloc_tag_valid,
    input logic [             `IPN_GRANULE_W:0] free_granules,
    input logic [               `IPN_PIECE_W:0] free_pieces,
    input logic                                 short_room,
    input logic                                 alloc_valid,
    input logic                                 alloc_dead,
    input logic [              `IPN_ADDR_W-1:0] alloc_addr,
    input logic [               `IPN_LEN_W-1:0] alloc_length,
    input logic [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    input logic                                 alloc_first,
    input logic                                 alloc_last,
    input logic [        `IPN_REQ_SERIAL_W-1:0] alloc_serial,
    input logic                                 np_release_valid,
    input logic                                 offer_valid,
    input logic                                 offered,
    input logic                                 advance,
    input logic                                 bus_master,
    input logic                                 ext_tag,
    input logic                                 cpl_cfg_ext_tag_en,
    input logic                                 fresh,
    input logic                                 leave,
    input logic [               `IPN_SEQ_W-1:0] stamp,
    input logic                                 stamp_ok,
    input logic                                 first,
    input logic                                 from_head,
    input logic                                 queue_empty
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;

  wire issue = piece_valid && piece_ready;

  function automatic int piece_dws(input logic [`IPN_LEN_W-1:0] length);
    return (length == 0) ? 1024 : int'(length);
  endfunction

  // MRRS in force when the piece on offer was cut
  logic [`IPN_MRRS_W-1:0] cut_mrrs;
  logic [`IPN_MRRS_W-1:0] again_mrrs;

  always_ff @(posedge clk) begin
    again_mrrs <= mrrs_reg;
    if (advance) cut_mrrs <= mrrs_reg;
    else if (!piece_valid && !fresh) cut_mrrs <= again_mrrs;
  end

  function automatic int mrrs_bytes(input logic [`IPN_MRRS_W-1:0] mrrs);
    return 128 << ((mrrs > 5) ? 5 : mrrs);
  endfunction

  function automatic logic short_tag(input logic [`IPN_TAG_W-1:0] tag);
    return int'(tag) < `IPN_TAGS_SHORT;
  endfunction

  // Piece handshake: held until taken, withdrawn only for a reason. Extended Tag Field
  // Enable clearing withdraws a piece with a long tag, or one over the short class's cap.
  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && piece_valid && !piece_ready ##1 piece_valid |-> $stable(
      {piece_addr, piece_length, piece_first_be, piece_last_be, piece_tag, piece_tc, piece_attr}
  ));

  a_withdraw_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && piece_valid && !piece_ready |=>
      piece_valid || !req_rst_n || !cpl_rst_n || !bus_master ||
      (!ext_tag && (!short_tag($past(piece_tag)) || !short_room)));

  // The tag class and the cap on live pieces of the enable in force
  a_offer_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && !ext_tag |-> short_tag(piece_tag));

  a_offer_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid |-> (ext_tag ? (free_pieces != 0) : short_room));

  // The same caps counted as ring entries in use, and the class of the offer one cycle after
  // the enable is clear on the input. Both are proved with the ring space and the tag pool.
  localparam integer ShortCap = (`IPN_PIECES_SHORT < `IPN_PIECES) ? `IPN_PIECES_SHORT :
      `IPN_PIECES;

  a_issue_cap_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (`IPN_PIECES - int'(free_pieces)) < (ext_tag ? `IPN_PIECES : ShortCap));

  a_withdraw_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && piece_valid && !$past(cpl_cfg_ext_tag_en) |-> short_tag(piece_tag));

  a_offer_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && !offered |->
      alloc_tag_valid && (free_pieces != 0) && (free_granules >= alloc_granules));

  a_dead_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_dead |-> (free_pieces != 0) && alloc_last && (alloc_granules == 0));

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !req_rst_n |-> !piece_valid && !alloc_valid && !np_release_valid && !head_pop);

  a_no_piece_in_completer_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !cpl_rst_n |-> !piece_valid);

  // One ring entry per cycle, and each piece is issued with its entry
  a_alloc_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> (issue && !alloc_dead) || (!piece_valid && alloc_dead));

  a_issue_allocates :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> alloc_valid && !alloc_dead);

  a_piece_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (alloc_addr == piece_addr) && (alloc_length == piece_length));

  // A piece stays inside one MRRS block and never crosses 4 KB
  a_piece_in_mrrs_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (int'(piece_addr[11:0]) % mrrs_bytes(
      cut_mrrs
  )) + 4 * piece_dws(
      piece_length
  ) <= mrrs_bytes(
      cut_mrrs
  ));

  a_piece_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid |-> piece_addr[1:0] == 2'b00);

  a_one_dw_last_be :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && (piece_length == 1) |-> piece_last_be == 4'h0);

  // A read never passes an earlier posted write of its port. The stamp is judged on the
  // counts of two cycles back, when the read is first found clear, because a long wait
  // can later wrap the counts past it.
  function automatic logic stamp_clear(input logic [`IPN_SEQ_W-1:0] value,
                                       input logic [`IPN_SEQ_W-1:0] retired,
                                       input logic [`IPN_SEQ_W-1:0] arrived);
    logic [`IPN_SEQ_W-1:0] distance;
    distance = value - retired;
    return (distance == 0) || (distance > arrived - retired);
  endfunction

  a_stamp_clear_on_entry :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      $past(req_rst_n) && $past(req_rst_n, 2) && $past(
      advance && from_head && head_valid
  ) && stamp_ok |-> stamp_clear(
      stamp, $past(fwd_retire_count, 2), $past(fwd_arrival_count, 2)
  ));

  a_stamp_clear_on_wait :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      $past(req_rst_n) && $past(req_rst_n, 2) && offer_valid && first && stamp_ok && !$past(
      stamp_ok
  ) |-> stamp_clear(
      stamp, $past(fwd_retire_count, 2), $past(fwd_arrival_count, 2)
  ));

  a_first_piece_stamped :
  assert property (@(posedge clk) disable iff (!rst_n) issue && alloc_first |-> stamp_ok);

  // Pieces of one request follow each other without a gap
  logic                         chain_open;
  logic                         chain_seen;
  logic [      `IPN_ADDR_W-1:0] chain_next;
  logic [`IPN_REQ_SERIAL_W-1:0] chain_serial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_seen <= 1'b0;
    end else if (alloc_valid) begin
      chain_seen <= 1'b1;
    end
    if (!req_rst_n) begin
      chain_open <= 1'b0;
    end else if (alloc_valid) begin
      chain_open   <= !alloc_last;
      chain_next   <= {alloc_addr[`IPN_ADDR_W-1:2], 2'b00} + 4 * piece_dws(alloc_length);
      chain_serial <= alloc_serial;
    end else if (leave) begin
      chain_open <= 1'b0;
    end
  end

  a_chain_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && chain_open |-> !alloc_first && (alloc_serial == chain_serial) &&
      (alloc_addr == chain_next));

  a_chain_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !chain_open |-> alloc_first && (!chain_seen || (alloc_serial != chain_serial)));

  // Every read taken from the queue leaves exactly once
  int taken;
  int left_count;

  always_ff @(posedge clk) begin
    if (!req_rst_n) begin
      taken      <= 0;
      left_count <= 0;
    end else begin
      taken      <= taken + int'(head_pop && head_valid);
      left_count <= left_count + int'(leave);
    end
  end

  a_leave_has_read :
  assert property (@(posedge clk) disable iff (!req_rst_n) leave |-> offer_valid);

  a_one_in_stage :
  assert property (@(posedge clk) disable iff (!req_rst_n) taken - left_count == int'(offer_valid));

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!req_rst_n) taken - left_count <= 1);

  a_release_follows_leave :
  assert property (@(posedge clk) disable iff (!req_rst_n) np_release_valid == $past(
      leave && req_rst_n
  ));

  a_empty_means_idle :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      queue_empty |-> !offer_valid && !head_valid);

endmodule

bind ipn_splitter ipn_splitter_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_rst_n        (req_rst_n),
    .cpl_rst_n        (cpl_rst_n),
    .head_valid       (head_valid),
    .head_pop         (head_pop),
    .fwd_retire_count (fwd_retire_count),
    .fwd_arrival_count(fwd_arrival_count),
    .mrrs_reg         (mrrs_reg),
    .piece_valid      (piece_valid),
    .piece_ready      (piece_ready),
    .piece_addr       (piece_addr),
    .piece_length     (piece_length),
    .piece_first_be   (piece_first_be),
    .piece_last_be    (piece_last_be),
    .piece_tag        (piece_tag),
    .piece_tc         (piece_tc),
    .piece_attr       (piece_attr),
    .alloc_tag_valid  (alloc_tag_valid),
    .free_granules    (free_granules),
    .free_pieces      (free_pieces),
    .short_room       (short_room),
    .alloc_valid      (alloc_valid),
    .alloc_dead       (alloc_dead),
    .alloc_addr       (alloc_addr),
    .alloc_length     (alloc_length),
    .alloc_granules   (alloc_granules),
    .alloc_first      (alloc_first),
    .alloc_last       (alloc_last),
    .alloc_serial     (alloc_serial),
    .np_release_valid (np_release_valid),
    .offer_valid      (offer_valid_reg),
    .offered          (offered_reg),
    .advance          (advance),
    .bus_master       (bus_master_reg),
    .ext_tag          (ext_tag_reg),
    .cpl_cfg_ext_tag_en(cpl_cfg_ext_tag_en),
    .fresh            (fresh_reg),
    .leave            (leave),
    .stamp            (stamp_reg),
    .stamp_ok         (stamp_ok_reg),
    .first            (first_reg),
    .from_head        (from_head),
    .queue_empty      (queue_empty)
);
