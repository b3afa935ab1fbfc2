// Cover points bound into ipn_splitter: the non-posted queue, tracker and completion buffer
// of its read path are full, and the short tag class at work

`include "ipn_defs.vh"

module ipn_cov_splitter (
    input wire                    clk,
    input wire                    req_rst_n,
    input wire [`IPN_NPQ_IDX_W:0] queued_count,
    input wire                    splitting,
    input wire                    offer_waiting,
    input wire                    tracker_room,
    input wire                    granule_room,
    input wire                    ext_tag_withdraw,
    input wire                    short_cap_wait
);

  // A read's header credit comes back when it leaves the splitter, so the queue is full when
  // it holds every read the credits allow besides the one being split
  np_queue_full: cover property (
      @(posedge clk) req_rst_n && queued_count + splitting == `IPN_NP_QUEUE_DEPTH);

  tracker_full: cover property (@(posedge clk) req_rst_n && !tracker_room);

  cbuf_full: cover property (
      @(posedge clk) req_rst_n && offer_waiting && tracker_room && !granule_room);

  // A piece on offer withdrawn as Extended Tag Field Enable clears, and a piece that waits
  // only for the cap of the short class
  offer_withdrawn_ext_tag: cover property (@(posedge clk) req_rst_n && ext_tag_withdraw);

  issue_refused_short_cap: cover property (@(posedge clk) req_rst_n && short_cap_wait);

endmodule

bind ipn_splitter ipn_cov_splitter u_cov (
    .clk          (clk),
    .req_rst_n    (req_rst_n),
    .queued_count (queued_count),
    .splitting    (offer_valid_reg),
    .offer_waiting(offer_valid_reg && !offered_reg),
    .tracker_room (tracker_room),
    .granule_room (free_granules >= {{(`IPN_GRANULE_W + 1 - GranWidth) {1'b0}}, cut_granules}),
    .ext_tag_withdraw(offer_valid_reg && offered_reg && req_rst_n && cpl_rst_n &&
        bus_master_reg && !held_allowed),
    .short_cap_wait(offer_valid_reg && !offered_reg && req_rst_n && cpl_rst_n && stamp_ok_reg &&
        !ended && !kill && alloc_tag_valid && !ext_tag_reg && tracker_room && !short_room &&
        (free_granules >= {{(`IPN_GRANULE_W + 1 - GranWidth) {1'b0}}, cut_granules}))
);
