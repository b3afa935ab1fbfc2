// Assertions of the read path tracker: tags, granules, buffer writes and the intake lists

`include "ipn_defs.vh"

module ipn_tracker_checker (
    input wire clk,
    input wire rst_n,

    input wire                                 alloc_valid,
    input wire                                 alloc_piece,
    input wire [               `IPN_TAG_W-1:0] alloc_tag,
    input wire                                 alloc_tag_valid,
    input wire                                 alloc_ext_tag,
    input wire                                 short_room,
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
    input wire commit_live,
    input wire commit_waiting,
    input wire commit_tag_match,
    input wire ctx_head_valid,
    input wire ctx_head_copied,
    input wire ctx_head_valid_copied,
    input wire rec_head_malformed_copied,
    input wire stale_insert_at_head,
    input wire retire_granules_copied,
    input wire retire_mark_copied,

    input wire [2:0] ctx_head,
    input wire [7:0] head_onehot,
    input wire [2:0] rec_head,
    input wire [7:0] rec_head_onehot,
    input wire [7:0] ctx_recorded,
    input wire [3:0] ctx_count,
    input wire rec_waiting,
    input wire rec_ahead,
    input wire early_one,
    input wire early_two,
    input wire [`IPN_PIECE_W-1:0] commit_piece,
    input wire [`IPN_PIECES-1:0] commit_onehot,
    input wire walk_due,
    input wire walk_tag_stable,

    input wire                        check_pass,
    input wire [`IPN_REQ_BYTES_W-1:0] check_received,
    input wire [`IPN_REQ_BYTES_W-1:0] check_bytes,
    input wire                        commit_write,
    input wire [`IPN_REQ_BYTES_W-1:0] commit_received,
    input wire [`IPN_REQ_BYTES_W-1:0] commit_bytes,

    input wire [`IPN_PIECE_W-1:0] tail_index,
    input wire [`IPN_PIECE_W-1:0] retire_index,
    input wire [`IPN_PIECE_W:0] free_pieces,
    input wire [`IPN_TAG_W-1:0] commit_tag,
    input wire [`IPN_PIECES-1:0] piece_waiting,
    input wire [`IPN_PIECES-1:0] piece_tag_held,
    input wire [7:0] ctx_valid,
    input wire [7:0] ctx_live,
    input wire [8*`IPN_PIECE_W-1:0] ctx_pieces,
    input wire [8*`IPN_TAG_W-1:0] ctx_tags,
    input wire [ `IPN_PIECES-1:0] completed,
    input wire [ `IPN_PIECES-1:0] timed_out,
    input wire [ `IPN_PIECES-1:0] flushed,

    input wire                        alloc_inherits,
    input wire [     `IPN_PIECES-1:0] mark_hits,
    input wire [`IPN_REQ_BYTES_W-1:0] piece_received[`IPN_PIECES],
    input wire [     `IPN_PIECES-1:0] piece_complete,
    input wire [     `IPN_PIECES-1:0] piece_orphan,
    input wire                        head_sync,
    input wire                        head_present,
    input wire [    `IPN_PIECE_W-1:0] head_index,
    input wire [`IPN_REQ_BYTES_W-1:0] head_received,
    input wire                        head_complete,
    input wire                        commit_poisoned,
    input wire                        ev_cpl_valid,
    input wire [ `IPN_ERR_TYPE_W-1:0] ev_cpl_err_type
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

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

  // What the splitter sees changes only through its ring entries and our frees, so a piece
  // on offer keeps its tag and its room. The one exception is a fall of Extended Tag Field
  // Enable, after which the pool shows a tag of the short class.
  a_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && alloc_tag_valid && !alloc_piece ##1
      (alloc_ext_tag || !$past(alloc_ext_tag)) |->
      alloc_tag_valid && $stable(alloc_tag));
  a_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && !alloc_valid |=> (free_pieces >= $past(free_pieces)) &&
      (free_granules >= $past(free_granules)) && (short_room || !$past(short_room)));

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

  // Twin of the ring proof, stricter than the clash above: an issue never takes a granule
  // of the piece that retires in the same cycle either
  reg granule_taken;
  integer t;

  always @* begin
    granule_taken = 1'b0;
    for (t = 0; t < (1 << `IPN_MAX_PIECE_GRANULES_W); t = t + 1) begin
      if (alloc_piece && (t < alloc_granules) &&
          granule_busy_reg[(gran_tail+t)%`IPN_GRANULES]) begin
        granule_taken = 1'b1;
      end
    end
  end

  a_granules_once :
  assert property (@(posedge clk) disable iff (!rst_n) !granule_taken);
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

  // The intake's live bit of the head context matches the piece arrays
  a_commit_live_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> commit_live == (commit_waiting && commit_tag_match));

  // The intake's copy of the head context matches the context list
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_head_valid |-> ctx_head_copied);
  a_head_valid_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_head_valid_copied);
  a_record_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rec_waiting |-> rec_head_malformed_copied);
  // A completion that becomes the head as the one it counted on fails, which the head's
  // copy of the check takes apart from the other contexts
  c_stale_insert_at_head :
  cover property (@(posedge clk) disable iff (!rst_n) stale_insert_at_head);

  // The intake's one-hot pointers and record flags follow its binary pointers and counts
  reg [7:0] recorded_ref;
  reg [2:0] age;
  integer k;

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      age = k[2:0] - ctx_head;
      recorded_ref[k] = ({1'b0, age} < rec_count);
    end
  end

  a_head_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_onehot == (8'd1 << ctx_head) && rec_head_onehot == (8'd1 << rec_head) &&
      ctx_recorded == recorded_ref && rec_waiting == (rec_count != 0) &&
      rec_ahead == (rec_count > ctx_count) && early_one == (rec_count - ctx_count > 4'd0) &&
      early_two == (rec_count - ctx_count > 4'd1));
  a_commit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_onehot == ({{(`IPN_PIECES - 1) {1'b0}}, 1'b1} << commit_piece));

  // The copies at the retire pointer match the entry there
  a_retire_granules_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail != retire_ptr |-> retire_granules_copied);
  a_retire_mark_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_ptr != retire_ptr |-> retire_mark_copied);

  // A piece the walker may time out still holds the tag sampled a cycle before
  a_walk_tag_stable :
  assert property (@(posedge clk) disable iff (!rst_n) walk_due |-> walk_tag_stable);

  // The free count matches the granules reserved
  a_free_granules_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_granules == `IPN_GRANULES - $countones(granule_busy_reg));

  // Byte counts: a passing check and the commit behind it stay inside the piece
  a_bytes_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) check_pass |-> check_received <= check_bytes);
  a_commit_in_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |-> commit_received <= commit_bytes);

  // Outcomes: a piece is live from its issue until it completes, times out or is flushed
  reg [`IPN_PIECES-1:0] piece_live_reg;
  wire [`IPN_PIECES-1:0] outcome = completed | timed_out | flushed;

  always @(posedge clk) begin
    if (!rst_n) begin
      piece_live_reg <= {`IPN_PIECES{1'b0}};
    end else begin
      piece_live_reg <= piece_live_reg & ~outcome;
      if (alloc_piece) piece_live_reg[tail_index] <= 1'b1;
    end
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((completed & timed_out) | (completed & flushed) | (timed_out & flushed)) == 0 &&
      (outcome & ~piece_live_reg) == 0);
  a_outcome_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> !piece_live_reg[retire_index]);
  a_issue_into_ended :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !piece_live_reg[tail_index]);

  // A completion commits only to a live piece that holds the tag it was issued with
  reg [`IPN_TAG_W-1:0] issued_tag_reg[0:`IPN_PIECES-1];

  always @(posedge clk) begin
    if (alloc_piece) issued_tag_reg[tail_index] <= alloc_tag;
  end

  a_commit_live_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_pass |->
      piece_live_reg[commit_piece] && issued_tag_reg[commit_piece] == commit_tag);

  // Helper invariants of the outcome proof: a piece is live exactly while it waits, and
  // then holds its tag, a live context's piece waits with the context's tag, and no slot
  // outside the ring waits
  reg contexts_live_ok;
  reg outside_idle;
  reg [`IPN_PIECE_W-1:0] ctx_piece;
  reg [`IPN_PIECE_W:0] ring_offset;
  integer c;
  integer p;

  always @* begin
    contexts_live_ok = 1'b1;
    for (c = 0; c < 8; c = c + 1) begin
      ctx_piece = ctx_pieces[c*`IPN_PIECE_W+:`IPN_PIECE_W];
      if (ctx_valid[c] && ctx_live[c] && !(piece_live_reg[ctx_piece] &&
          issued_tag_reg[ctx_piece] == ctx_tags[c*`IPN_TAG_W+:`IPN_TAG_W])) begin
        contexts_live_ok = 1'b0;
      end
    end
    outside_idle = 1'b1;
    for (p = 0; p < `IPN_PIECES; p = p + 1) begin
      ring_offset = p[`IPN_PIECE_W:0] - retire_ptr;
      if ({1'b0, ring_offset[`IPN_PIECE_W-1:0]} >= live_count && piece_waiting[p]) begin
        outside_idle = 1'b0;
      end
    end
  end

  // Prefix of each piece when its request ended: the bytes it had received then, not
  // counting a commit in the cycle of the end mark, which came after the failure. A piece
  // issued after its request ended has none.
  reg [`IPN_PIECES-1:0] end_seen_reg;
  reg [`IPN_PIECES-1:0] end_complete_reg;
  reg [`IPN_REQ_BYTES_W-1:0] end_received_reg[`IPN_PIECES];
  integer m;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_seen_reg <= {`IPN_PIECES{1'b0}};
    end else begin
      for (m = 0; m < `IPN_PIECES; m = m + 1) begin
        if (mark_hits[m] && !end_seen_reg[m]) begin
          end_seen_reg[m]     <= 1'b1;
          end_received_reg[m] <= piece_received[m];
          end_complete_reg[m] <= piece_complete[m];
        end
      end
      if (alloc_valid) begin
        end_seen_reg[tail_index]     <= alloc_inherits;
        end_received_reg[tail_index] <= '0;
        end_complete_reg[tail_index] <= 1'b0;
      end
    end
  end

  // The return engine's snapshot never shows more of an ended piece than that prefix
  a_head_prefix_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_sync && head_present && end_seen_reg[head_index] |->
      (head_received <= end_received_reg[head_index]) &&
      (!head_complete || end_complete_reg[head_index]));

  // Poisoned data taken for its piece is reported, and data that came after the end is not
  wire commit_ended = end_seen_reg[commit_piece] || mark_hits[commit_piece];

  a_late_poison_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_poisoned && (commit_ended || piece_orphan[commit_piece]) |=> !ev_cpl_valid);
  a_taken_poison_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_poisoned && !commit_ended && !piece_orphan[commit_piece] |=>
      ev_cpl_valid && (ev_cpl_err_type == `IPN_ERR_POISONED));

  a_live_is_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_live_reg == piece_waiting && (piece_waiting & ~piece_tag_held) == 0);
  a_context_live :
  assert property (@(posedge clk) disable iff (!rst_n) contexts_live_ok);
  a_outside_ring_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      outside_idle && free_pieces == `IPN_PIECES - live_count);

endmodule

bind ipn_tracker ipn_tracker_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alloc_valid           (alloc_valid),
    .alloc_piece           (alloc_piece),
    .alloc_tag             (alloc_tag),
    .alloc_tag_valid       (alloc_tag_valid),
    .alloc_ext_tag         (alloc_ext_tag),
    .short_room            (short_room),
    .alloc_granules        (alloc_granules),
    .free_granules         (u_ring.free_granules_reg),
    .gran_tail             (u_ring.gran_tail_reg[`IPN_GRANULE_W-1:0]),
    .free_push             (free_valid_reg),
    .free_tag              (free_tag_reg),
    .quarantine_push       (quarantine_valid),
    .quarantine_tag        (quarantine_tag),
    .quarantine_release    (u_tag_pool.release_now),
    .quarantine_release_tag(u_tag_pool.quarantine_head_tag),
    .retire                (retire),
    .retire_granule        (u_table.granule_reg[retire_index]),
    .retire_granules       (u_table.granules_reg[retire_index]),
    .retire_tag_held       (u_table.tag_held_reg[retire_index]),
    .tail                  (u_ring.tail_reg),
    .return_ptr            (u_ring.return_reg),
    .retire_ptr            (u_ring.retire_reg),
    .walk_ptr              (walk_ptr),
    .row_a_valid           (u_intake.u_writer.row_a_valid),
    .row_b_valid           (u_intake.u_writer.row_b_valid),
    .row_a                 (u_intake.u_writer.wr_row_reg),
    .write_granule         (u_table.granule_reg[u_intake.u_writer.wr_piece_reg]),
    .write_granules        (u_table.granules_reg[u_intake.u_writer.wr_piece_reg]),
    .write_piece_live      (u_table.tag_held_reg[u_intake.u_writer.wr_piece_reg]),
    .ctx_insert            (u_intake.insert),
    .ctx_tail_busy         (u_intake.ctx_valid_reg[u_intake.ctx_tail_reg]),
    .rec_push              (cpl_valid),
    .rec_count             (u_intake.rec_count_reg),
    .commit_valid          (commit_valid),
    .commit_pass           (commit_pass),
    .commit_live           (commit_live),
    .commit_waiting        (u_table.waiting_reg[commit_piece]),
    .commit_tag_match      (u_table.tag_reg[commit_piece] == commit_tag),
    .ctx_head_valid        (u_intake.ctx_valid_reg[u_intake.ctx_head_reg]),
    .ctx_head_copied       (
        u_intake.head_piece_reg == u_intake.ctx_piece_reg[u_intake.ctx_head_reg] &&
        u_intake.head_tag_reg == u_intake.ctx_tag_reg[u_intake.ctx_head_reg] &&
        u_intake.head_data_reg == u_intake.ctx_data_reg[u_intake.ctx_head_reg] &&
        u_intake.head_final_reg == u_intake.ctx_final_reg[u_intake.ctx_head_reg] &&
        u_intake.head_status_reg == u_intake.ctx_status_reg[u_intake.ctx_head_reg] &&
        u_intake.head_received_reg == u_intake.ctx_received_reg[u_intake.ctx_head_reg] &&
        u_intake.head_row_lo_reg == u_intake.ctx_row_lo_reg[u_intake.ctx_head_reg] &&
        u_intake.head_row_hi_reg == u_intake.ctx_row_hi_reg[u_intake.ctx_head_reg] &&
        u_intake.head_closed_reg == u_intake.ctx_closed_reg[u_intake.ctx_head_reg] &&
        u_intake.head_checked_reg == (u_intake.ctx_ok_reg[u_intake.ctx_head_reg] &&
            !u_intake.ctx_stale_reg[u_intake.ctx_head_reg])),
    .ctx_head_valid_copied (
        u_intake.head_valid_reg == u_intake.ctx_valid_reg[u_intake.ctx_head_reg]),
    .stale_insert_at_head  (u_intake.insert_at_head && u_intake.insert_stale),
    .rec_head_malformed_copied (
        u_intake.u_records.head_malformed_reg ==
        u_intake.u_records.fifo_reg[u_intake.u_records.head_reg][0]),
    .retire_granules_copied(u_ring.retire_granules_reg == u_table.granules_reg[retire_index]),
    .retire_mark_copied    (u_ring.retire_mark_reg == u_table.close_mark_reg[retire_index]),
    .ctx_head              (u_intake.ctx_head_reg),
    .head_onehot           (u_intake.head_onehot_reg),
    .commit_piece          (commit_piece),
    .commit_onehot         (commit_onehot),
    .rec_head              (u_intake.u_records.head_reg),
    .rec_head_onehot       (u_intake.u_records.head_onehot_reg),
    .ctx_recorded          (u_intake.ctx_recorded_reg),
    .ctx_count             (u_intake.ctx_count_reg),
    .rec_waiting           (u_intake.rec_waiting_reg),
    .rec_ahead             (u_intake.rec_ahead_reg),
    .early_one             (u_intake.early_one_reg),
    .early_two             (u_intake.early_two_reg),
    .walk_due              (
        u_timeout.waiting && u_timeout.expired_reg &&
        u_timeout.expired_at_reg == u_timeout.walk_reg),
    .walk_tag_stable       (quarantine_tag == u_table.tag_reg[walk_index]),
    .check_pass            (u_intake.u_check.s2_valid_reg && u_intake.u_check.s2_sop_reg &&
                            u_intake.u_check.s2_ok),
    .check_received        (u_intake.u_check.s2_new_received),
    .check_bytes           (u_intake.u_check.s2_bytes_reg),
    .commit_write          (commit_valid && commit_pass && commit_data),
    .commit_received       (commit_received),
    .commit_bytes          (u_table.bytes_reg[commit_piece]),
    .tail_index            (tail_index),
    .retire_index          (retire_index),
    .free_pieces           (free_pieces),
    .commit_tag            (commit_tag),
    .piece_waiting         (u_table.waiting_reg),
    .piece_tag_held        (u_table.tag_held_reg),
    .ctx_valid             (u_intake.ctx_valid_reg),
    .ctx_live              (u_intake.ctx_live_reg),
    .ctx_pieces            ({
        u_intake.ctx_piece_reg[7], u_intake.ctx_piece_reg[6], u_intake.ctx_piece_reg[5],
        u_intake.ctx_piece_reg[4], u_intake.ctx_piece_reg[3], u_intake.ctx_piece_reg[2],
        u_intake.ctx_piece_reg[1], u_intake.ctx_piece_reg[0]}),
    .ctx_tags              ({
        u_intake.ctx_tag_reg[7], u_intake.ctx_tag_reg[6], u_intake.ctx_tag_reg[5],
        u_intake.ctx_tag_reg[4], u_intake.ctx_tag_reg[3], u_intake.ctx_tag_reg[2],
        u_intake.ctx_tag_reg[1], u_intake.ctx_tag_reg[0]}),
    .completed             (commit_onehot & {`IPN_PIECES{commit_valid && commit_pass && commit_free}}),
    .timed_out             ({{(`IPN_PIECES - 1) {1'b0}}, walk_timeout} << walk_index),
    .flushed               (u_table.flush_now),
    .alloc_inherits        (alloc_inherits),
    .mark_hits             (u_table.mark_hits),
    .piece_received        (u_table.received_reg),
    .piece_complete        (u_table.complete_reg),
    .piece_orphan          (u_table.orphan_reg),
    .head_sync             (head_sync),
    .head_present          (head_present),
    .head_index            (head_sample_reg[`IPN_PIECE_W-1:0]),
    .head_received         (head_received),
    .head_complete         (head_complete),
    .commit_poisoned       (commit_valid && commit_pass && commit_data && commit_poison),
    .ev_cpl_valid          (ev_cpl_valid),
    .ev_cpl_err_type       (ev_cpl_err_type)
);
