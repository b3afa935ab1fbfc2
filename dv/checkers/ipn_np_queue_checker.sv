// Assertions for ipn_np_queue

`include "ipn_defs.vh"

module ipn_np_queue_checker #(
    parameter integer EntryWidth = 120
) (
    input logic                      clk,
    input logic                      req_rst_n,
    input logic                      push_valid,
    input logic [    EntryWidth-1:0] write_word,
    input logic                      head_valid,
    input logic                      head_pop,
    input logic [    EntryWidth-1:0] read_word,
    input logic                      read_enable,
    input logic [`IPN_NPQ_IDX_W-1:0] read_addr,
    input logic [`IPN_NPQ_IDX_W-1:0] write_addr,
    input logic [  `IPN_NPQ_IDX_W:0] count,
    input logic [  `IPN_WINDOWS-1:0] window_busy,
    input logic                      push_window,
    input logic                      head_window
);

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;

  // Reference copy of the queue, emptied by the requester reset
  localparam integer ShadowSize = 64;

  logic [  EntryWidth-1:0] shadow          [  ShadowSize];
  int                      shadow_head;
  int                      shadow_count;
  int                      window_reads    [`IPN_WINDOWS];
  logic [`IPN_WINDOWS-1:0] window_expected;

  always_ff @(posedge clk) begin
    int count_next;
    int reads_next [`IPN_WINDOWS];
    if (!req_rst_n) begin
      shadow_head  <= 0;
      shadow_count <= 0;
      foreach (window_reads[w]) window_reads[w] <= 0;
    end else begin
      count_next = shadow_count;
      reads_next = window_reads;
      if (head_pop && head_valid) begin
        shadow_head <= (shadow_head + 1) % ShadowSize;
        count_next--;
        reads_next[head_window]--;
      end
      if (push_valid) begin
        shadow[(shadow_head+shadow_count)%ShadowSize] <= write_word;
        count_next++;
        reads_next[push_window]++;
      end
      shadow_count <= count_next;
      window_reads <= reads_next;
    end
  end

  always_comb begin
    foreach (window_reads[w]) window_expected[w] = window_reads[w] != 0;
  end

  // Never refused, so never pushed when full
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!req_rst_n) push_valid |-> count < Depth);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!req_rst_n) count == shadow_count);

  // The head is the oldest read, unchanged until taken
  a_head_in_order :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      head_valid |-> (shadow_count != 0) && (read_word == shadow[shadow_head]));

  a_head_held :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      $past(req_rst_n) && head_valid && !head_pop |=> !req_rst_n || (head_valid && $stable(
      read_word
  )));

  a_head_when_stored :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      (count != 0) && !head_valid |=> head_valid || !req_rst_n);

  a_ram_no_collision :
  assert property (@(posedge clk) disable iff (!req_rst_n)
      read_enable && push_valid |-> read_addr != write_addr);

  a_window_busy :
  assert property (@(posedge clk) disable iff (!req_rst_n) window_busy == window_expected);

  // A requester reset discards everything
  a_reset_empties :
  assert property (@(posedge clk) !req_rst_n |=> count == 0 && !head_valid);

endmodule

bind ipn_np_queue ipn_np_queue_checker #(
    .EntryWidth(EntryWidth)
) u_checker (
    .clk        (clk),
    .req_rst_n  (req_rst_n),
    .push_valid (write_enable),
    .write_word (write_word),
    .head_valid (head_valid),
    .head_pop   (head_pop),
    .read_word  (read_word),
    .read_enable(read_enable),
    .read_addr  (read_addr),
    .write_addr (write_ptr_reg),
    .count      (count),
    .window_busy(window_busy),
    .push_window(push_window),
    .head_window(head_window)
);
