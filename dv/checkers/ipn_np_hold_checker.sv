// Assertions bound into ipn_np_hold

`include "ipn_defs.vh"

module ipn_np_hold_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire [  `IPN_WINDOWS-1:0]   hold,
    input wire                        req_valid,
    input wire                        req_posted,
    input wire                        req_malformed,
    input wire                        req_np_overflow,
    input wire [`IPN_REQ_TAG_W-1:0]   req_tag,
    input wire                        window_held,
    input wire                        fwd_valid,
    input wire                        fwd_posted,
    input wire                        fwd_malformed,
    input wire                        fwd_np_overflow,
    input wire [`IPN_BAR_HIT_W-1:0]   fwd_bar_hit,
    input wire [`IPN_REQ_TAG_W-1:0]   fwd_tag,
    input wire                        push,
    input wire                        pop,
    input wire                        queue_full,
    input wire                        held_empty
);

  int failures = 0;

  // Requests waiting, counted from the handshakes
  int waiting;

  always @(posedge clk) begin
    if (!rst_n) waiting <= 0;
    else waiting <= waiting + (push ? 1 : 0) - (pop ? 1 : 0);
  end

  // Posted records are never held back
  a_posted_passes:
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_posted |-> fwd_valid && fwd_posted)
  else begin
    failures++;
    $error("a_posted_passes");
  end

  // The parser's credit check leaves room for every request that must wait
  a_room_to_hold:
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_posted && !req_malformed && !req_np_overflow &&
      (window_held || !held_empty) |-> !queue_full)
  else begin
    failures++;
    $error("a_room_to_hold");
  end

  // No request of a held window is decided while its window is held, except a receiver
  // overflow
  a_held_window_not_decided:
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && !fwd_posted && !fwd_malformed && !fwd_np_overflow |->
      !((fwd_bar_hit[`IPN_BAR_HIT_BAR2] && hold[`IPN_WIN_DIRECT]) ||
        (fwd_bar_hit[`IPN_BAR_HIT_BAR4] && hold[`IPN_WIN_LUT])))
  else begin
    failures++;
    $error("a_held_window_not_decided");
  end

  // Waiting requests go on only when no window of the side is held
  a_pop_after_release:
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> hold == '0)
  else begin
    failures++;
    $error("a_pop_after_release");
  end

  // One record per cycle toward the translator
  a_one_record:
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && req_valid))
  else begin
    failures++;
    $error("a_one_record");
  end

  // A non-posted request goes on in its own cycle only with nothing waiting, unless it is a
  // receiver overflow, and the FIFO is full only with the whole depth waiting
  a_pass_in_order:
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && req_valid && !fwd_posted && !fwd_malformed && !fwd_np_overflow |->
      waiting == 0)
  else begin
    failures++;
    $error("a_pass_in_order");
  end

  a_full_at_depth:
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_full == (waiting == `IPN_NP_QUEUE_DEPTH))
  else begin
    failures++;
    $error("a_full_at_depth");
  end

  a_depth:
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting >= 0 && waiting <= `IPN_NP_QUEUE_DEPTH && (held_empty == (waiting == 0)))
  else begin
    failures++;
    $error("a_depth");
  end

  // A held request leaves with all ten bits of the tag it came with
  logic [`IPN_REQ_TAG_W-1:0] held_tags[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_tags.delete();
    end else begin
      if (pop) begin
        if (held_tags.size() == 0 || fwd_tag != held_tags[0]) begin
          failures++;
          $error("a_held_tag");
        end
        if (held_tags.size() != 0) void'(held_tags.pop_front());
      end
      if (push) held_tags.push_back(req_tag);
    end
  end

endmodule

bind ipn_np_hold ipn_np_hold_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold         (hold),
    .req_valid    (req_valid),
    .req_posted   (req_posted),
    .req_malformed(req_malformed),
    .req_np_overflow(req_np_overflow),
    .req_tag      (req_tag),
    .window_held  (window_held),
    .fwd_valid    (fwd_valid),
    .fwd_posted   (fwd_posted),
    .fwd_malformed(fwd_malformed),
    .fwd_np_overflow(fwd_np_overflow),
    .fwd_bar_hit  (fwd_bar_hit),
    .fwd_tag      (fwd_tag),
    .push         (push),
    .pop          (pop),
    .queue_full   (queue_full),
    .held_empty   (queue_empty)
);
