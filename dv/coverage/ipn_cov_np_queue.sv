// Cover points bound into ipn_np_queue

`include "ipn_defs.vh"

module ipn_cov_np_queue (
    input wire                    clk,
    input wire                    req_rst_n,
    input wire [`IPN_NPQ_IDX_W:0] count
);

  np_queue_full: cover property (@(posedge clk) req_rst_n && count == `IPN_NP_QUEUE_DEPTH);

endmodule

bind ipn_np_queue ipn_cov_np_queue u_cov (
    .clk      (clk),
    .req_rst_n(req_rst_n),
    .count    (count)
);
