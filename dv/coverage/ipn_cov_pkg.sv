// State shared between the bound cover modules and the tests

package ipn_cov_pkg;
  // Commit sequencer state, written by the module bound into ipn_commit_seq
  logic [2:0] commit_state;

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
