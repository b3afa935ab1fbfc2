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
    input wire                    s2h_reads_empty
);

  // The top-level cover module crosses the state with the port resets
  always_comb ipn_cov_pkg::commit_state = state;

  localparam logic [2:0] StateDrain = 3'd3;

  // The receiver of the new mode can no longer send, so its reads are the ones left behind
  wire blocked_reads = (new_sender == `IPN_SIDE_HOST) ? !s2h_reads_empty : !h2s_reads_empty;

  commit_drain_waits_on_read: cover property (
      @(posedge clk) rst_n && state == StateDrain && !drained);

  oneway_entry_blocked_side_reads: cover property (
      @(posedge clk) rst_n && state == StateDrain && entering && blocked_reads);

endmodule

bind ipn_commit_seq ipn_cov_commit u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state_reg),
    .drained        (drained),
    .entering       (entering_reg),
    .new_sender     (new_sender_reg),
    .h2s_reads_empty(h2s_reads_empty),
    .s2h_reads_empty(s2h_reads_empty)
);
