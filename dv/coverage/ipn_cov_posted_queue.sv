// Cover points bound into ipn_posted_queue: its entries or rows run out

`include "ipn_defs.vh"

module ipn_cov_posted_queue (
    input wire clk,
    input wire rst_n,
    input wire entries_full,
    input wire alloc_valid,
    input wire alloc_ok
);

  posted_queue_entries_full: cover property (@(posedge clk) rst_n && entries_full);

  posted_queue_refuses: cover property (@(posedge clk) rst_n && alloc_valid && !alloc_ok);

endmodule

bind ipn_posted_queue ipn_cov_posted_queue u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .entries_full(entries_used_reg[EntryWidth]),
    .alloc_valid (alloc_valid),
    .alloc_ok    (alloc_ok)
);
