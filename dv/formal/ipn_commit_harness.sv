// Commit sequencer proof: a commit whose drains have ended flips within a bound

`include "ipn_defs.vh"

module ipn_commit_harness #(
    // Cycles from the end of the drains to the flip, after the lock check
    parameter integer FLIP_BOUND = 36,
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                    commit_start,
    input wire                    shadow_write,
    input wire [`IPN_SCOPE_W-1:0] shadow_scope,
    input wire                    lock,

    input wire [                `IPN_WIN_CTRL_W-1:0] check_ctrl,
    input wire [                    `IPN_PAGE_W-1:0] check_target,
    input wire [             `IPN_SECURE_RANGES-1:0] shadow_range_enable,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_base,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_limit,
    input wire [             `IPN_SECURE_RANGES-1:0] live_range_enable,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_base,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_limit,

    input wire seg_copy_done,
    input wire seg_scan_hit,

    input wire [`IPN_WINDOWS-1:0] host_win_busy,
    input wire [`IPN_WINDOWS-1:0] secure_win_busy,

    input wire [1:0] live_mode,
    input wire [1:0] shadow_mode,
    input wire       h2s_reads_empty,
    input wire       s2h_reads_empty,
    input wire       to_host_send_empty,
    input wire       to_secure_send_empty,
    input wire       to_host_others_quiet,
    input wire       to_secure_others_quiet,
    input wire       host_exit_ready,
    input wire       secure_exit_ready
);

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire busy;
  wire done_event;
  wire refused_event;

  // The register block starts a commit only while none runs
  always @* begin
    if (commit_start) begin
      assume (!busy);
    end
  end

  // Drains ended: no read of any window outstanding, both read paths and both queues
  // toward a sender empty, and both old senders ready to leave
  wire drains_ended = (host_win_busy == 0) && (secure_win_busy == 0) && h2s_reads_empty &&
      s2h_reads_empty && to_host_send_empty && to_secure_send_empty && host_exit_ready &&
      secure_exit_ready;
  wire checked = busy && (dut.state_reg != 3'd1);

  reg [6:0] wait_reg;
  always @(posedge clk) begin
    if (!rst_n || !checked || !drains_ended || done_event) begin
      wait_reg <= 0;
    end else if (wait_reg != 7'h7F) begin
      wait_reg <= wait_reg + 7'd1;
    end
  end

  // Waiting time against the phase of the commit, so that induction closes
  wire [2:0] state = dut.state_reg;
  wire [6:0] guard = {2'b00, dut.guard_reg};
  wire phase_ok = (guard <= 7'd16) &&
      ((state != 3'd2) || (wait_reg + guard <= 7'd16)) &&
      ((state != 3'd3) || (wait_reg <= 7'd17)) &&
      ((state != 3'd6) || (wait_reg + guard <= 7'd34)) &&
      ((state != 3'd4) || (wait_reg <= 7'd35)) &&
      ((state != 3'd5) || (wait_reg <= 7'd36));

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (phase_ok);
      end
      a_flip_bound : assert (wait_reg <= FLIP_BOUND);
      // A checked commit never ends in a refusal
      if (checked) begin
        a_checked_not_refused : assert (!refused_event);
      end
    end
  end

  ipn_commit_seq dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .commit_start          (commit_start),
      .shadow_write          (shadow_write),
      .shadow_scope          (shadow_scope),
      .lock                  (lock),
      .check_ctrl            (check_ctrl),
      .check_target          (check_target),
      .shadow_range_enable   (shadow_range_enable),
      .shadow_range_base     (shadow_range_base),
      .shadow_range_limit    (shadow_range_limit),
      .live_range_enable     (live_range_enable),
      .live_range_base       (live_range_base),
      .live_range_limit      (live_range_limit),
      .seg_copy_start        (),
      .seg_copy_epoch        (),
      .seg_copy_done         (seg_copy_done),
      .seg_scan_hit          (seg_scan_hit),
      .host_win_busy         (host_win_busy),
      .secure_win_busy       (secure_win_busy),
      .live_mode             (live_mode),
      .shadow_mode           (shadow_mode),
      .h2s_reads_empty       (h2s_reads_empty),
      .s2h_reads_empty       (s2h_reads_empty),
      .to_host_send_empty    (to_host_send_empty),
      .to_secure_send_empty  (to_secure_send_empty),
      .to_host_others_quiet  (to_host_others_quiet),
      .to_secure_others_quiet(to_secure_others_quiet),
      .host_exit_ready       (host_exit_ready),
      .secure_exit_ready     (secure_exit_ready),
      .host_posted_filter    (),
      .secure_posted_filter  (),
      .pacer_stop            (),
      .host_rx_hold          (),
      .secure_rx_hold        (),
      .host_hold             (),
      .secure_hold           (),
      .copy_enable           (),
      .live_epoch            (),
      .busy                  (busy),
      .refused               (),
      .commits_done          (),
      .done_event            (done_event),
      .refused_event         (refused_event)
  );

endmodule
