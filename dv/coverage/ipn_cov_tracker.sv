// Cover points bound into ipn_tracker: completions and flushes that meet the timeout walker

`include "ipn_defs.vh"

module ipn_cov_tracker (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Walker
    input wire                    timeout_armed,
    input wire                    walk_busy,
    input wire [`IPN_PIECE_W-1:0] walk_index,
    input wire                    walk_timeout,
    input wire [  `IPN_TAG_W-1:0] walk_tag,
    input wire                    walk_flush_pending,
    input wire [`IPN_LADDR_W-1:0] walk_start_la,
    input wire [`IPN_REQ_BYTES_W-1:0] walk_bytes,

    // Tags
    input wire                    alloc_piece,
    input wire [  `IPN_TAG_W-1:0] alloc_tag,
    input wire [`IPN_PIECE_W-1:0] alloc_index,
    input wire                    free_push,
    input wire [  `IPN_TAG_W-1:0] free_tag,
    input wire                    quarantine_push,
    input wire [  `IPN_TAG_W-1:0] quarantine_tag,
    input wire                    quarantine_release,
    input wire [  `IPN_TAG_W-1:0] quarantine_release_tag,

    // Start beat in the intake's check
    input wire                    check_start,
    input wire                    check_hit,
    input wire [`IPN_PIECE_W-1:0] check_piece,
    input wire [  `IPN_TAG_W-1:0] check_tag,
    input wire                    check_ok,
    input wire                    check_with_data,
    input wire                    check_final,
    input wire [ `IPN_BCNT_W:0] check_bc,
    input wire [`IPN_LADDR_W-1:0] check_la,
    input wire                    check_expected
);

  localparam integer Tags = `IPN_TAGS;
  localparam integer BytesW = `IPN_REQ_BYTES_W;

  // Last completion against the expiry
  wire tie_last_cpl = rst_n && timeout_armed && check_start && check_hit &&
      (check_piece == walk_index) && check_ok && check_with_data && check_final;

  timeout_tie_last_cpl: cover property (@(posedge clk) tie_last_cpl);

  always @(posedge clk) begin
    if (tie_last_cpl) ipn_cov_pkg::timeout_tie_last_cpl++;
  end

  // Deferred flush landing on an expired piece
  wire deferred_expiry = rst_n && timeout_armed && !walk_busy && walk_flush_pending && !flush;

  deferred_flush_expiry: cover property (@(posedge clk) deferred_expiry);

  always @(posedge clk) begin
    if (deferred_expiry) ipn_cov_pkg::deferred_flush_expiry++;
  end

  // Tags followed from a timeout through the quarantine to their next piece. The
  // quarantine push comes a cycle after the walker's release, with the tag sampled then.
  logic timeout_push_reg;
  logic [Tags-1:0] timed_out_reg;
  logic [Tags-1:0] released_reg;
  logic [Tags-1:0] reused_reg;
  logic [Tags-1:0] first_seen_reg;
  logic [`IPN_PIECE_W-1:0] reuse_piece_reg[Tags];
  logic [`IPN_LADDR_W-1:0] old_start_la_reg[Tags];
  logic [BytesW-1:0] old_bytes_reg[Tags];

  // A completion of the timed-out request starts at some offset of it: its byte count is
  // what was left from there, and its lower address is the request's start plus the offset
  wire [BytesW-1:0] old_bytes = old_bytes_reg[check_tag];
  wire [BytesW-1:0] old_offset = old_bytes - check_bc;
  wire old_request = (check_bc <= old_bytes) &&
      (check_la == old_start_la_reg[check_tag] + old_offset[`IPN_LADDR_W-1:0]);

  wire on_reused = rst_n && check_start && check_hit && reused_reg[check_tag] &&
      (check_piece == reuse_piece_reg[check_tag]);
  wire reuse_stale_cpl = on_reused && old_request && !check_expected;
  wire reuse_first_cpl = on_reused && check_ok && !first_seen_reg[check_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_push_reg <= 1'b0;
      timed_out_reg    <= '0;
      released_reg     <= '0;
      reused_reg       <= '0;
      first_seen_reg   <= '0;
    end else begin
      timeout_push_reg <= walk_timeout;
      if (free_push) begin
        timed_out_reg[free_tag] <= 1'b0;
        reused_reg[free_tag]    <= 1'b0;
      end
      if (quarantine_push) begin
        timed_out_reg[quarantine_tag] <= timeout_push_reg;
        reused_reg[quarantine_tag]    <= 1'b0;
      end
      if (quarantine_release && timed_out_reg[quarantine_release_tag]) begin
        released_reg[quarantine_release_tag] <= 1'b1;
      end
      if (alloc_piece) begin
        timed_out_reg[alloc_tag]  <= 1'b0;
        released_reg[alloc_tag]   <= 1'b0;
        reused_reg[alloc_tag]     <= released_reg[alloc_tag];
        first_seen_reg[alloc_tag] <= 1'b0;
      end
      if (reuse_first_cpl) first_seen_reg[check_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_timeout) begin
      old_start_la_reg[walk_tag] <= walk_start_la;
      old_bytes_reg[walk_tag]    <= walk_bytes;
    end
    if (alloc_piece) reuse_piece_reg[alloc_tag] <= alloc_index;
  end

  reuse_after_timeout_stale_cpl: cover property (@(posedge clk) reuse_stale_cpl);
  reuse_after_timeout_first_cpl: cover property (@(posedge clk) reuse_first_cpl);

  always @(posedge clk) begin
    if (reuse_stale_cpl) ipn_cov_pkg::reuse_after_timeout_stale_cpl++;
    if (reuse_first_cpl) ipn_cov_pkg::reuse_after_timeout_first_cpl++;
  end

endmodule

bind ipn_tracker ipn_cov_tracker u_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .flush                 (flush),
    .timeout_armed         (
        u_timeout.waiting && u_timeout.expired_reg &&
        u_timeout.expired_at_reg == u_timeout.walk_reg),
    .walk_busy             (walk_busy),
    .walk_index            (walk_index),
    .walk_timeout          (walk_timeout),
    .walk_tag              (walk_tag),
    .walk_flush_pending    (u_table.flush_pending_reg[walk_index]),
    .walk_start_la         (
        {u_table.addr_dw_reg[walk_index][`IPN_LADDR_W-3:0], 2'b00} +
        {{(`IPN_LADDR_W - 2) {1'b0}}, u_table.first_byte_reg[walk_index]}),
    .walk_bytes            (u_table.bytes_reg[walk_index]),
    .alloc_piece           (alloc_piece),
    .alloc_tag             (alloc_tag),
    .alloc_index           (tail_index),
    .free_push             (free_valid_reg),
    .free_tag              (free_tag_reg),
    .quarantine_push       (quarantine_valid),
    .quarantine_tag        (quarantine_tag),
    .quarantine_release    (u_tag_pool.release_now),
    .quarantine_release_tag(u_tag_pool.quarantine_head_tag),
    .check_start           (u_intake.u_check.s2_valid_reg && u_intake.u_check.s2_sop_reg),
    .check_hit             (u_intake.u_check.s2_hit_reg),
    .check_piece           (u_intake.u_check.s2_piece_reg),
    .check_tag             (u_intake.u_check.s2_tag_reg),
    .check_ok              (u_intake.u_check.s2_ok),
    .check_with_data       (u_intake.u_check.s2_with_data_reg),
    .check_final           (u_intake.u_check.s2_final),
    .check_bc              (u_intake.u_check.s2_bc_reg),
    .check_la              (u_intake.u_check.s2_la_reg),
    .check_expected        (
        u_intake.u_check.s2_bc_reg == u_intake.u_check.expected &&
        u_intake.u_check.s2_la_reg == u_intake.u_check.next_la)
);
