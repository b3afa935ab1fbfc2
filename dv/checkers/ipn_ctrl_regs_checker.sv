// Assertions for ipn_ctrl_regs

`include "ipn_defs.vh"

module ipn_ctrl_regs_checker #(
    parameter integer LUT_WINDOW_EN = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [              15:0] s_axil_awaddr,
    input logic [              31:0] s_axil_wdata,
    input logic                      s_axil_awvalid,
    input logic                      s_axil_awready,
    input logic                      s_axil_wvalid,
    input logic                      s_axil_wready,
    input logic                      shadow_write,
    input logic                      segment_write,
    input logic                      s_axil_bvalid,
    input logic                      s_axil_bready,
    input logic [               1:0] s_axil_bresp,
    input logic [              15:0] s_axil_araddr,
    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic                      s_axil_rvalid,
    input logic                      s_axil_rready,
    input logic [              31:0] s_axil_rdata,
    input logic [               1:0] s_axil_rresp,
    input logic                      live_epoch,
    input logic                      lock,
    input logic [              15:0] cpl_timeout_us,
    input logic [              31:0] contain_mask,
    input logic                      contain_exit,
    input logic                      log_pop,
    input logic [`IPN_CNT_COUNT-1:0] host_counter_clear,
    input logic [`IPN_CNT_COUNT-1:0] secure_counter_clear,
    input logic                      irq,
    input logic [               7:0] irq_status,
    input logic [               7:0] irq_enable,
    input logic                      commit_busy,
    input logic                      copy_enable,
    input logic                      commit_flip,
    input logic                      host_posted_filter,
    input logic                      secure_posted_filter,
    input logic                      pacer_stop,
    input logic                      us_tick,
    input logic [              31:0] time_us,
    input logic [              15:0] time_high_next
);

  // rst_n in the last cycle, and in the last two. A property that compares cycles starts only
  // once they are high, because a reset of one cycle changes the state it looks back on.
  logic past_valid;
  logic past_valid2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid  <= 1'b0;
      past_valid2 <= 1'b0;
    end else begin
      past_valid  <= 1'b1;
      past_valid2 <= past_valid;
    end
  end

  wire write_handshake = s_axil_awvalid && s_axil_awready;
  wire read_handshake = s_axil_arvalid && s_axil_arready;
  wire write_accept = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready;

  // AXI write channel
  a_ready_pair :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready);
  a_write_needs_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_handshake |-> s_axil_wvalid && !s_axil_bvalid);
  a_bvalid_next :
  assert property (@(posedge clk) disable iff (!rst_n) write_handshake |=> s_axil_bvalid);
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  // Nothing is taken in reset, the first cycle included
  a_ready_low_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // No response without a write
  a_bvalid_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid);
  a_bvalid_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && s_axil_bvalid && !$past(s_axil_bvalid && !s_axil_bready) |->
      $past(write_accept));

  // AXI read channel
  a_rvalid_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_handshake |=> !s_axil_rvalid ##1 s_axil_rvalid);
  a_no_read_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata));
  a_rvalid_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_rvalid);
  a_rvalid_from_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && s_axil_rvalid && !$past(s_axil_rvalid && !s_axil_rready) |->
      $past(read_handshake, 2));
  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rresp == `IPN_AXI_RESP_OKAY);

  // Segment words, {side, segment, word}, as a read accepted now must return them. A write
  // accepted in the same cycle is seen by later reads only.
  localparam int SegmentWords = 4 * `IPN_SEGMENTS;

  logic [31:0] segment_words[SegmentWords];
  logic [ 1:0] segment_check;
  logic [31:0] segment_expect[2];

  wire segment_address = (s_axil_araddr & 16'hF800) == `IPN_REG_SEGMENTS_HOST;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (segment_words[index]) segment_words[index] <= '0;
      segment_check <= '0;
    end else begin
      if (write_accept && segment_write && LUT_WINDOW_EN != 0)
        segment_words[s_axil_awaddr[10:2]] <=
            s_axil_awaddr[2] ? s_axil_wdata : (s_axil_wdata & 32'hFFFF_E001);
      segment_check <= {segment_check[0], read_handshake && segment_address};
      segment_expect[0] <= segment_words[s_axil_araddr[10:2]];
      segment_expect[1] <= segment_expect[0];
    end
  end

  a_segment_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_check[1] |-> s_axil_rvalid && (s_axil_rdata == segment_expect[1]));
  c_segment_read_over_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_handshake && segment_address && write_accept && segment_write &&
      (s_axil_awaddr[10:2] == s_axil_araddr[10:2]));

  // Side-effect pulses come only from an accepted write
  a_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{host_counter_clear, secure_counter_clear, contain_exit, log_pop}) |-> write_handshake);
  a_one_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({host_counter_clear, secure_counter_clear}));

  // Plain registers
  a_lock_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(lock) |-> lock);
  a_timeout_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_timeout_us >= `IPN_CPL_TIMEOUT_MIN && cpl_timeout_us <= `IPN_CPL_TIMEOUT_MAX);
  a_overflow_contains :
  assert property (@(posedge clk) disable iff (!rst_n)
      contain_mask[`IPN_ERR_RECEIVER_OVERFLOW]);
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // Microsecond time
  // us_tick is the tick of the previous cycle, when the count took its step. The upper half
  // keeps its successor ready for the wrap of the lower half.
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |-> time_us == $past(time_us) + {31'd0, us_tick});
  a_time_high_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_high_next == time_us[31:16] + 16'd1);

  // Commit
  // The shadow set changes only on shadow_write (see its own checker), so it is frozen
  a_shadow_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) commit_busy |-> !shadow_write);
  a_copy_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) copy_enable |-> commit_busy);
  a_copy_before_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && commit_flip |-> $past(copy_enable));
  a_epoch_by_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && (live_epoch != $past(live_epoch)) |-> $past(commit_flip));

  // The pacer stop belongs to a running commit, the entry filter also to the cycle after
  // it like the hold, and only one port is filtered
  a_pacer_stop_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) pacer_stop |-> commit_busy);
  a_filter_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && (host_posted_filter || secure_posted_filter) |->
      commit_busy || $past(commit_busy));
  a_one_filter :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(host_posted_filter && secure_posted_filter));

  c_commit_done :
  cover property (@(posedge clk) disable iff (!rst_n) commit_flip);

endmodule

bind ipn_ctrl_regs ipn_ctrl_regs_checker #(
    .LUT_WINDOW_EN(LUT_WINDOW_EN)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .shadow_write        (shadow_write),
    .segment_write       (segment_write),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_araddr       (s_axil_araddr),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .live_epoch          (live_epoch),
    .lock                (lock),
    .cpl_timeout_us      (cpl_timeout_us),
    .contain_mask        (contain_mask),
    .contain_exit        (contain_exit),
    .log_pop             (log_pop),
    .host_counter_clear  (host_counter_clear),
    .secure_counter_clear(secure_counter_clear),
    .irq                 (irq),
    .irq_status          (irq_status_reg),
    .irq_enable          (irq_enable_reg),
    .commit_busy         (commit_busy),
    .copy_enable         (copy_enable),
    .commit_flip         (commit_flip),
    .host_posted_filter  (host_posted_filter),
    .secure_posted_filter(secure_posted_filter),
    .pacer_stop          (pacer_stop),
    .us_tick             (us_tick),
    .time_us             (time_us),
    .time_high_next      (time_high_next_reg)
);
