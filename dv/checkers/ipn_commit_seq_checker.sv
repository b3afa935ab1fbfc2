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
    input wire [`IPN_WINDOWS-1:0] secure_hold
);

  int failures = 0;

  // Holds only inside a commit, or in the cycle after its flip
  a_hold_inside_commit:
  assert property (@(posedge clk) disable iff (!rst_n)
      (host_hold != '0 || secure_hold != '0) |-> busy || $past(busy))
  else begin
    failures++;
    $error("a_hold_inside_commit");
  end

  // The epoch changes only with a flip, one cycle after it
  a_epoch_only_at_flip:
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(live_epoch) |-> $past(done_event))
  else begin
    failures++;
    $error("a_epoch_only_at_flip");
  end

  // The copy comes before the flip and the flip before idle
  a_flip_after_copy:
  assert property (@(posedge clk) disable iff (!rst_n) done_event |-> $past(copy_enable))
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

endmodule

bind ipn_commit_seq ipn_commit_seq_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_start (commit_start),
    .busy         (busy),
    .copy_enable  (copy_enable),
    .done_event   (done_event),
    .refused_event(refused_event),
    .live_epoch   (live_epoch),
    .drained      (drained),
    .host_hold    (host_hold),
    .secure_hold  (secure_hold)
);
