// State shared between the bound cover modules and the tests

`include "ipn_defs.vh"

package ipn_cov_pkg;
  // Commit sequencer state, written by the module bound into ipn_commit_seq
  logic [2:0] commit_state;

  // Read path and posted queue state, written by the modules bound into ipn_read_path and
  // ipn_dir. The no-read build has no read path, so these start at zero.
  logic [`IPN_WINDOWS-1:0] host_half_windows = '0;
  logic [`IPN_WINDOWS-1:0] secure_half_windows = '0;
  logic host_reads_waiting = 1'b0;
  logic secure_reads_waiting = 1'b0;
  logic to_host_writes_queued = 1'b0;
  logic to_secure_writes_queued = 1'b0;

  // Exact corner cases, counted by the bound cover modules. A directed test reads its
  // own count at the end and fails when the case was never reached.
  int unsigned timeout_tie_last_cpl = 0;
  int unsigned remap_half_completed = 0;
  int unsigned reuse_after_timeout_stale_cpl = 0;
  int unsigned reuse_after_timeout_first_cpl = 0;
  int unsigned oneway_entry_reads_open = 0;
  int unsigned mps_shrink_commit_queued = 0;
  int unsigned deferred_flush_expiry = 0;
endpackage
