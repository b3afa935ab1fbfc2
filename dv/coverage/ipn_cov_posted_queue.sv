// Cover points bound into ipn_posted_queue: its entries or rows run out, and the walk of the
// register records that an egress reset flushed, with what it keeps and holds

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
    input wire late_scratch_dropped,
    input wire fetch_bypass,
    input wire walk_scratch_kept,
    input wire late_scratch_kept,
    input wire register_head_held,
    input wire forward_head_held
);

  posted_queue_entries_full: cover property (@(posedge clk) rst_n && entries_full);

  posted_queue_refuses: cover property (@(posedge clk) rst_n && alloc_valid && !alloc_ok);

  register_walk_reads: cover property (@(posedge clk) rst_n && walk_read_register);

  register_walk_join: cover property (@(posedge clk) rst_n && walk_join_register);

  register_flushed_scratch: cover property (
      @(posedge clk) rst_n && (walk_scratch_dropped || late_scratch_dropped));

  posted_queue_fetch_bypass: cover property (@(posedge clk) rst_n && fetch_bypass);

  register_walk_scratch_kept: cover property (@(posedge clk) rst_n && walk_scratch_kept);

  register_late_scratch_kept: cover property (@(posedge clk) rst_n && late_scratch_kept);

  register_head_walk_held: cover property (@(posedge clk) rst_n && register_head_held);

  forward_head_walk_held: cover property (@(posedge clk) rst_n && forward_head_held);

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
    .late_scratch_dropped(late_register && late_scratch && !late_fresh),
    .fetch_bypass        (fetch_bypass),
    .walk_scratch_kept   (walk_write && (walk_offset_reg >= ScratchFirstDw[OffsetWidth-1:0]) &&
                          (walk_offset_reg <= ScratchLastDw[OffsetWidth-1:0])),
    .late_scratch_kept   (late_write && late_scratch),
    .register_head_held  (head_present && !dropping && walk_busy &&
                          (head_kind == `IPN_PREC_REGISTER)),
    .forward_head_held   (head_present && !dropping && head_forward_held &&
                          (head_kind == `IPN_PREC_FORWARD))
);
