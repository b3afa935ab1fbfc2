// Cover points bound into ipn_commit_seq

`include "ipn_defs.vh"

module ipn_cov_commit (
    input wire                    clk,
    input wire                    rst_n,
    input wire [             2:0] state,
    input wire                    drained,
    input wire                    entering,
    input wire                    new_sender,
    input wire                    h2s_reads_empty,
    input wire                    s2h_reads_empty,
    input wire                    commit_start,
    input wire [`IPN_SCOPE_W-1:0] dirty,
    input wire                    mode_enters,
    input wire                    shadow_sender,
    input wire                    rx_hold
);

  // The top-level cover module crosses the state with the port resets
  always_comb ipn_cov_pkg::commit_state = state;

  localparam logic [2:0] StateDrain = 3'd3;

  // The receiver of the new mode can no longer send, so its reads are the ones left behind
  wire blocked_reads = (new_sender == `IPN_SIDE_HOST) ? !s2h_reads_empty : !h2s_reads_empty;

  // The new sender's RX stream is held in the last step of an entry
  oneway_entry_rx_hold: cover property (@(posedge clk) rst_n && rx_hold);

  commit_drain_waits_on_read: cover property (
      @(posedge clk) rst_n && state == StateDrain && !drained);

  oneway_entry_blocked_side_reads: cover property (
      @(posedge clk) rst_n && state == StateDrain && entering && blocked_reads);

  // Windows that the requested commit changes, as the sequencer takes them from the scope
  wire all_changed = dirty[`IPN_SCOPE_ALL];
  wire [`IPN_WINDOWS-1:0] host_changed = {
    dirty[`IPN_SCOPE_HOST_LUT] || all_changed, dirty[`IPN_SCOPE_HOST_DIRECT] || all_changed
  };
  wire [`IPN_WINDOWS-1:0] secure_changed = {
    dirty[`IPN_SCOPE_SECURE_LUT] || all_changed, dirty[`IPN_SCOPE_SECURE_DIRECT] || all_changed
  };

  wire remap_half = rst_n && commit_start &&
      ((host_changed & ipn_cov_pkg::host_half_windows) != '0 ||
       (secure_changed & ipn_cov_pkg::secure_half_windows) != '0);

  // The receiver is the side that is not the new sender
  wire receiver_reads = (shadow_sender == `IPN_SIDE_HOST) ? ipn_cov_pkg::secure_reads_waiting :
      ipn_cov_pkg::host_reads_waiting;
  wire entry_reads = rst_n && commit_start && mode_enters && receiver_reads;

  remap_half_completed: cover property (@(posedge clk) remap_half);

  oneway_entry_reads_open: cover property (@(posedge clk) entry_reads);

  always @(posedge clk) begin
    if (remap_half) ipn_cov_pkg::remap_half_completed++;
    if (entry_reads) ipn_cov_pkg::oneway_entry_reads_open++;
  end

endmodule

bind ipn_commit_seq ipn_cov_commit u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state_reg),
    .drained        (drained),
    .entering       (entering_reg),
    .new_sender     (new_sender_reg),
    .h2s_reads_empty(h2s_reads_empty),
    .s2h_reads_empty(s2h_reads_empty),
    .commit_start   (commit_start),
    .dirty          (dirty_reg),
    .mode_enters    (mode_enters),
    .shadow_sender  (shadow_mode[1]),
    .rx_hold        (rx_hold_reg)
);
