// Cover points bound into ipn_splitter: the non-posted queue, tracker and completion buffer
// of its read path are full

`include "ipn_defs.vh"

module ipn_cov_splitter (
    input wire                    clk,
    input wire                    req_rst_n,
    input wire [`IPN_NPQ_IDX_W:0] queued_count,
    input wire                    splitting,
    input wire                    offer_waiting,
    input wire                    tracker_room,
    input wire                    granule_room
);

  // A read's header credit comes back when it leaves the splitter, so the queue is full when
  // it holds every read the credits allow besides the one being split
  np_queue_full: cover property (
      @(posedge clk) req_rst_n && queued_count + splitting == `IPN_NP_QUEUE_DEPTH);

  tracker_full: cover property (@(posedge clk) req_rst_n && !tracker_room);

  cbuf_full: cover property (
      @(posedge clk) req_rst_n && offer_waiting && tracker_room && !granule_room);

endmodule

bind ipn_splitter ipn_cov_splitter u_cov (
    .clk          (clk),
    .req_rst_n    (req_rst_n),
    .queued_count (queued_count),
    .splitting    (offer_valid_reg),
    .offer_waiting(offer_valid_reg && !offered_reg),
    .tracker_room (tracker_room),
    .granule_room (free_granules >= {{(`IPN_GRANULE_W + 1 - GranWidth) {1'b0}}, cut_granules})
);
