// Assertions bound into ipn_commit_seq

`include "ipn_defs.vh"

module ipn_commit_seq_checker (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    commit_start,
    input wire                    busy,
    input wire                    copy_enable,
    input wire                    done_event,
    input wire                    refused_event,
    input wire                    live_epoch,
    input wire                    drained,
    input wire [`IPN_WINDOWS-1:0] host_hold,
    input wire [`IPN_WINDOWS-1:0] secure_hold,
    input wire [             1:0] live_mode,
    input wire [             1:0] shadow_mode,
    input wire                    h2s_reads_empty,
    input wire                    s2h_reads_empty,
    input wire                    to_host_send_empty,
    input wire                    to_secure_send_empty,
    input wire                    host_exit_ready,
    input wire                    secure_exit_ready,
    input wire                    host_posted_filter,
    input wire                    secure_posted_filter,
    input wire                    pacer_stop,
    input wire [             2:0] state,
    input wire [`IPN_WINDOWS-1:0] host_win_busy,
    input wire [`IPN_WINDOWS-1:0] secure_win_busy
);

  // Cycles the filter must have been in force, the sampling cycle included, when the
  // send-empty flag is taken. Records decided before it reach the flag in this time.
  localparam int FilterGuard = 16;

  int failures = 0;

  // rst_n in the last cycle, and in the last two. A property that compares cycles starts
  // only once they are high, because a reset of one cycle changes the state it looks back on.
  logic past_valid;
  logic past_valid2;

  always_ff @(posedge clk) begin
    past_valid  <= rst_n;
    past_valid2 <= rst_n && past_valid;
  end

  // Mode change of the running commit, from the MODE pair at its COMMIT write
  logic entering;
  logic leaving;
  logic new_sender;
  logic old_sender;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entering   <= 1'b0;
      leaving    <= 1'b0;
      new_sender <= `IPN_SIDE_HOST;
      old_sender <= `IPN_SIDE_HOST;
    end else if (commit_start) begin
      entering   <= shadow_mode[0] && (!live_mode[0] || live_mode[1] != shadow_mode[1]);
      leaving    <= live_mode[0] && (!shadow_mode[0] || live_mode[1] != shadow_mode[1]);
      new_sender <= shadow_mode[1];
      old_sender <= live_mode[1];
    end
  end

  wire reads_empty = h2s_reads_empty && s2h_reads_empty;
  wire new_sender_send_empty = (new_sender == `IPN_SIDE_SECURE) ? to_secure_send_empty :
      to_host_send_empty;
  wire old_sender_exit_ready = (old_sender == `IPN_SIDE_SECURE) ? secure_exit_ready :
      host_exit_ready;
  wire receiver_filter = (new_sender == `IPN_SIDE_SECURE) ? host_posted_filter :
      secure_posted_filter;
  wire other_filter = (new_sender == `IPN_SIDE_SECURE) ? secure_posted_filter :
      host_posted_filter;

  // Cycles the filter of the receiver-to-be has been up, this one included, saturating
  logic [5:0] filter_before;
  wire  [6:0] filter_age = receiver_filter ? {1'b0, filter_before} + 7'd1 : 7'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) filter_before <= '0;
    else if (!receiver_filter) filter_before <= '0;
    else if (filter_before != '1) filter_before <= filter_before + 6'd1;
  end

  // Cycles of the hold of every window on both sides, this one included, saturating
  wire hold_all = (host_hold == '1) && (secure_hold == '1);
  logic [5:0] hold_before;
  wire  [6:0] hold_age = hold_all ? {1'b0, hold_before} + 7'd1 : 7'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) hold_before <= '0;
    else if (!hold_all) hold_before <= '0;
    else if (hold_before != '1) hold_before <= hold_before + 6'd1;
  end

  // A COMMIT write since the last flip
  logic commit_written;

  always_ff @(posedge clk) begin
    if (!rst_n || done_event) commit_written <= 1'b0;
    else if (commit_start) commit_written <= 1'b1;
  end

  // Holds only inside a commit, or in the cycle after its flip
  a_hold_inside_commit:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && (host_hold != '0 || secure_hold != '0) |-> busy || $past(busy))
  else begin
    failures++;
    $error("a_hold_inside_commit");
  end

  // The epoch changes only with a flip, one cycle after it
  a_epoch_only_at_flip:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && !$stable(live_epoch) |-> $past(done_event))
  else begin
    failures++;
    $error("a_epoch_only_at_flip");
  end

  // The copy comes before the flip and the flip before idle
  a_flip_after_copy:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && done_event |-> $past(copy_enable))
  else begin
    failures++;
    $error("a_flip_after_copy");
  end

  // Reads of the affected windows have drained when the copy is taken
  a_copy_drained:
  assert property (@(posedge clk) disable iff (!rst_n) copy_enable |-> drained)
  else begin
    failures++;
    $error("a_copy_drained");
  end

  // A commit ends in exactly one of a flip or a refusal
  a_one_end:
  assert property (@(posedge clk) disable iff (!rst_n) !(done_event && refused_event))
  else begin
    failures++;
    $error("a_one_end");
  end

  a_start_when_idle:
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> !busy)
  else begin
    failures++;
    $error("a_start_when_idle");
  end

  // The pacer is stopped exactly while a leaving commit runs
  a_pacer_stop_leaving:
  assert property (@(posedge clk) disable iff (!rst_n) pacer_stop == (busy && leaving))
  else begin
    failures++;
    $error("a_pacer_stop_leaving");
  end

  // Entry: both read paths and the queue toward the new sender were empty before the flip,
  // and the filter had been up for the guard when that was seen
  a_entry_flip_drained:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && done_event && entering |->
      $past(reads_empty && new_sender_send_empty, 2) && $past(filter_age, 2) >= FilterGuard)
  else begin
    failures++;
    $error("a_entry_flip_drained");
  end

  // Entry: every window of both sides has been held for HoldCycles at the flip, which is
  // 33 cycles before the drains were last seen, and stays held in the cycle after it
  localparam int HoldCycles = 36;

  a_entry_hold:
  assert property (@(posedge clk) disable iff (!rst_n)
      done_event && entering |-> hold_age >= HoldCycles ##1 hold_all)
  else begin
    failures++;
    $error("a_entry_hold");
  end

  // A change of mode holds every window at its flip and in the cycle after
  a_mode_hold_all:
  assert property (@(posedge clk) disable iff (!rst_n)
      done_event && (entering || leaving) |-> hold_all ##1 hold_all)
  else begin
    failures++;
    $error("a_mode_hold_all");
  end

  // The live mode changes only after a flip, and a flip needs a COMMIT write of its own
  a_mode_steady:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && !$stable(live_mode) |-> $past(done_event))
  else begin
    failures++;
    $error("a_mode_steady");
  end

  a_flip_by_commit:
  assert property (@(posedge clk) disable iff (!rst_n) done_event |-> commit_written)
  else begin
    failures++;
    $error("a_flip_by_commit");
  end

  // Entry: the filter rises only once both read paths have been seen empty
  a_filter_after_reads:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && $rose(receiver_filter) |-> $past(reads_empty, 2))
  else begin
    failures++;
    $error("a_filter_after_reads");
  end

  // Exit: the old sender's credits allowed the flip
  a_exit_flip_ready:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && done_event && leaving |-> $past(old_sender_exit_ready, 2))
  else begin
    failures++;
    $error("a_exit_flip_ready");
  end

  // The filter belongs to an entering commit and to the receiver-to-be alone, and it lasts
  // one cycle past the commit like the hold
  a_filter_in_entry:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && receiver_filter |-> entering && (busy || $past(busy)))
  else begin
    failures++;
    $error("a_filter_in_entry");
  end

  a_filter_receiver_only:
  assert property (@(posedge clk) disable iff (!rst_n) !other_filter)
  else begin
    failures++;
    $error("a_filter_receiver_only");
  end

  a_filter_through_flip:
  assert property (@(posedge clk) disable iff (!rst_n)
      done_event && entering |-> receiver_filter ##1 receiver_filter ##1 !receiver_filter)
  else begin
    failures++;
    $error("a_filter_through_flip");
  end

  a_filter_never_refused:
  assert property (@(posedge clk) disable iff (!rst_n) refused_event |-> !receiver_filter)
  else begin
    failures++;
    $error("a_filter_never_refused");
  end

  // Progress: once a commit has passed its check and every drain has ended, it flips
  // within FlipBound cycles more. The unit proof gives the same bound.
  localparam int FlipBound = 36;
  localparam logic [2:0] StateCheck = 3'd1;

  wire drains_ended = (host_win_busy == '0) && (secure_win_busy == '0) && reads_empty &&
      to_host_send_empty && to_secure_send_empty && host_exit_ready && secure_exit_ready;
  wire checked = busy && (state != StateCheck);
  logic [6:0] flip_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !checked || !drains_ended || done_event) flip_wait <= '0;
    else if (flip_wait != '1) flip_wait <= flip_wait + 7'd1;
  end

  a_flip_bound:
  assert property (@(posedge clk) disable iff (!rst_n) flip_wait <= FlipBound)
  else begin
    failures++;
    $error("a_flip_bound");
  end

  a_checked_not_refused:
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> !refused_event)
  else begin
    failures++;
    $error("a_checked_not_refused");
  end

  c_entry:
  cover property (@(posedge clk) disable iff (!rst_n) done_event && entering && !leaving);
  c_exit:
  cover property (@(posedge clk) disable iff (!rst_n) done_event && leaving && !entering);
  c_direction_change:
  cover property (@(posedge clk) disable iff (!rst_n) done_event && leaving && entering);
  c_exit_refused:
  cover property (@(posedge clk) disable iff (!rst_n) refused_event && leaving);

endmodule

bind ipn_commit_seq ipn_commit_seq_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .commit_start        (commit_start),
    .busy                (busy),
    .copy_enable         (copy_enable),
    .done_event          (done_event),
    .refused_event       (refused_event),
    .live_epoch          (live_epoch),
    .drained             (drained),
    .host_hold           (host_hold),
    .secure_hold         (secure_hold),
    .live_mode           (live_mode),
    .shadow_mode         (shadow_mode),
    .h2s_reads_empty     (h2s_reads_empty),
    .s2h_reads_empty     (s2h_reads_empty),
    .to_host_send_empty  (to_host_send_empty),
    .to_secure_send_empty(to_secure_send_empty),
    .host_exit_ready     (host_exit_ready),
    .secure_exit_ready   (secure_exit_ready),
    .host_posted_filter  (host_posted_filter),
    .secure_posted_filter(secure_posted_filter),
    .pacer_stop          (pacer_stop),
    .state               (state_reg),
    .host_win_busy       (host_win_busy),
    .secure_win_busy     (secure_win_busy)
);
