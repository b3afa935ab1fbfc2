// Cover points bound into ipn_posted_queue: its entries or rows run out, and the walk of the
// register records that an egress reset flushed

`include "ipn_defs.vh"

module ipn_cov_posted_queue (
    input wire clk,
    input wire rst_n,
    input wire entries_full,
    input wire alloc_valid,
    input wire alloc_ok,
    input wire walk_read_register,
    input wire walk_join_register,
    input wire walk_scratch_dropped,
    input wire late_scratch_dropped
);

  posted_queue_entries_full: cover property (@(posedge clk) rst_n && entries_full);

  posted_queue_refuses: cover property (@(posedge clk) rst_n && alloc_valid && !alloc_ok);

  register_walk_reads: cover property (@(posedge clk) rst_n && walk_read_register);

  register_walk_join: cover property (@(posedge clk) rst_n && walk_join_register);

  register_flushed_scratch: cover property (
      @(posedge clk) rst_n && (walk_scratch_dropped || late_scratch_dropped));

endmodule

bind ipn_posted_queue ipn_cov_posted_queue u_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .entries_full        (entries_used_reg[EntryWidth]),
    .alloc_valid         (alloc_valid),
    .alloc_ok            (alloc_ok),
    .walk_read_register  (walk_read_register),
    .walk_join_register  (walk_join && (rec_wr_kind == `IPN_PREC_REGISTER)),
    .walk_scratch_dropped(walk_loaded_reg && !walk_write),
    .late_scratch_dropped(late_register && late_scratch)
);
