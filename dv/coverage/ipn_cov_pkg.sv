// State shared between the bound cover modules

package ipn_cov_pkg;
  // Commit sequencer state, written by the module bound into ipn_commit_seq
  logic [2:0] commit_state;
endpackage
