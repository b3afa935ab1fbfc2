// Assertions of the read path tracker: tags, granules, buffer writes and the intake lists

`include "ipn_defs.vh"

module ipn_tracker_checker (
    input wire clk,
    input wire rst_n,

    input wire                                 alloc_piece,
    input wire [               `IPN_TAG_W-1:0] alloc_tag,
    input wire                                 alloc_tag_valid,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    input wire [             `IPN_GRANULE_W:0] free_granules,
    input wire [           `IPN_GRANULE_W-1:0] gran_tail,
    input wire                                 free_push,
    input wire [               `IPN_TAG_W-1:0] free_tag,
    input wire                                 quarantine_push,
    input wire [               `IPN_TAG_W-1:0] quarantine_tag,
    input wire                                 quarantine_release,
    input wire [               `IPN_TAG_W-1:0] quarantine_release_tag,

    input wire                                 retire,
    input wire [           `IPN_GRANULE_W-1:0] retire_granule,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] retire_granules,
    input wire                                 retire_tag_held,
    input wire [               `IPN_PIECE_W:0] tail,
    input wire [               `IPN_PIECE_W:0] return_ptr,
    input wire [               `IPN_PIECE_W:0] retire_ptr,
    input wire [               `IPN_PIECE_W:0] walk_ptr,

    input wire                                 row_a_valid,
    input wire                                 row_b_valid,
    input wire [          `IPN_CBUF_ROW_W-1:0] row_a,
    input wire [           `IPN_GRANULE_W-1:0] write_granule,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] write_granules,
    input wire                                 write_piece_live,

    input wire ctx_insert,
    input wire ctx_tail_busy,
    input wire rec_push,
    input wire [3:0] rec_count,
    input wire commit_valid,
    input wire commit_pass,
    input wire commit_live
);

  // Tags: a shadow of which tags a piece holds and which sit in quarantine
  reg [`IPN_TAGS-1:0] tag_live_reg;
  reg [`IPN_TAGS-1:0] tag_quarantined_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_live_reg        <= {`IPN_TAGS{1'b0}};
      tag_quarantined_reg <= {`IPN_TAGS{1'b0}};
    end else begin
      if (free_push) tag_live_reg[free_tag] <= 1'b0;
      if (quarantine_push) begin
        tag_live_reg[quarantine_tag]        <= 1'b0;
        tag_quarantined_reg[quarantine_tag] <= 1'b1;
      end
      if (quarantine_release) tag_quarantined_reg[quarantine_release_tag] <= 1'b0;
      if (alloc_piece) tag_live_reg[alloc_tag] <= 1'b1;
    end
  end

  a_alloc_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_piece |-> alloc_tag_valid && !tag_live_reg[alloc_tag] &&
      !tag_quarantined_reg[alloc_tag]);
  a_free_tag_was_live :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> tag_live_reg[free_tag]);
  a_quarantine_tag_was_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      quarantine_push |-> tag_live_reg[quarantine_tag]);
  a_release_was_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      quarantine_release |-> tag_quarantined_reg[quarantine_release_tag]);
  a_one_release_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(free_push && quarantine_push && free_tag == quarantine_tag));

  // Granules: each is reserved by one piece at a time
  reg [`IPN_GRANULES-1:0] granule_busy_reg;
  reg [`IPN_GRANULES-1:0] granule_clash_reg;
  integer g;

  always @(posedge clk) begin
    if (!rst_n) begin
      granule_busy_reg  <= {`IPN_GRANULES{1'b0}};
      granule_clash_reg <= {`IPN_GRANULES{1'b0}};
    end else begin
      granule_clash_reg <= {`IPN_GRANULES{1'b0}};
      if (retire) begin
        for (g = 0; g < retire_granules; g = g + 1) begin
          granule_busy_reg[(retire_granule+g)%`IPN_GRANULES] <= 1'b0;
        end
      end
      if (alloc_piece) begin
        for (g = 0; g < alloc_granules; g = g + 1) begin
          if (granule_busy_reg[(gran_tail+g)%`IPN_GRANULES] &&
              !(retire && ((gran_tail + g - retire_granule) % `IPN_GRANULES) < retire_granules))
            granule_clash_reg[(gran_tail+g)%`IPN_GRANULES] <= 1'b1;
          granule_busy_reg[(gran_tail+g)%`IPN_GRANULES] <= 1'b1;
        end
      end
    end
  end

  a_granule_reserved_once :
  assert property (@(posedge clk) disable iff (!rst_n) granule_clash_reg == 0);
  a_granules_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_piece |-> alloc_granules <= free_granules);
  a_free_granules_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_granules <= `IPN_GRANULES);

  // Ring order: retire <= return <= tail and retire <= walk <= tail
  wire [`IPN_PIECE_W:0] live_count = tail - retire_ptr;
  wire [`IPN_PIECE_W:0] returned_count = return_ptr - retire_ptr;
  wire [`IPN_PIECE_W:0] walked_count = walk_ptr - retire_ptr;

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live_count <= `IPN_PIECES);
  a_return_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) returned_count <= live_count);
  a_walk_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) walked_count <= live_count);
  a_retire_without_tag :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> !retire_tag_held);

  // Buffer writes stay inside the granules of their piece
  wire [`IPN_CBUF_ROW_W-1:0] write_base = {write_granule, 2'b00};
  wire [`IPN_CBUF_ROW_W-1:0] row_a_offset = row_a - write_base;
  wire [`IPN_CBUF_ROW_W-1:0] row_b_offset = row_a + 1'b1 - write_base;

  a_row_a_in_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_a_valid |-> write_piece_live && (row_a_offset < {2'b00, write_granules, 2'b00}));
  a_row_b_in_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_b_valid |-> write_piece_live && (row_b_offset < {2'b00, write_granules, 2'b00}));

  // Intake lists never overflow
  a_context_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_insert |-> !ctx_tail_busy);
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_count < 8);
  a_commit_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_pass |-> commit_live);

endmodule

bind ipn_tracker ipn_tracker_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alloc_piece           (alloc_piece),
    .alloc_tag             (alloc_tag),
    .alloc_tag_valid       (alloc_tag_valid),
    .alloc_granules        (alloc_granules),
    .free_granules         (free_granules_reg),
    .gran_tail             (gran_tail_reg[`IPN_GRANULE_W-1:0]),
    .free_push             (free_valid_reg),
    .free_tag              (free_tag_reg),
    .quarantine_push       (quarantine_valid),
    .quarantine_tag        (quarantine_tag),
    .quarantine_release    (u_tag_pool.release_now),
    .quarantine_release_tag(u_tag_pool.quarantine_head_tag),
    .retire                (retire),
    .retire_granule        (granule_reg[retire_index]),
    .retire_granules       (granules_reg[retire_index]),
    .retire_tag_held       (tag_held_reg[retire_index]),
    .tail                  (tail_reg),
    .return_ptr            (return_reg),
    .retire_ptr            (retire_reg),
    .walk_ptr              (walk_ptr),
    .row_a_valid           (u_intake.row_a_valid),
    .row_b_valid           (u_intake.row_b_valid),
    .row_a                 (u_intake.wr_row_reg),
    .write_granule         (granule_reg[u_intake.wr_piece_reg]),
    .write_granules        (granules_reg[u_intake.wr_piece_reg]),
    .write_piece_live      (tag_held_reg[u_intake.wr_piece_reg]),
    .ctx_insert            (u_intake.insert),
    .ctx_tail_busy         (u_intake.ctx_valid_reg[u_intake.ctx_tail_reg]),
    .rec_push              (cpl_valid),
    .rec_count             (u_intake.rec_count_reg),
    .commit_valid          (commit_valid),
    .commit_pass           (commit_pass),
    .commit_live           (commit_live)
);
