// Cover points bound into ipn_tx_arbiter, on its ports

module ipn_cov_tx_arbiter (
    input wire clk,
    input wire rst_n,
    input wire head_valid,
    input wire cpl_valid,
    input wire piece_valid,
    input wire rcpl_valid,
    input wire msix_valid
);

  egress_five_sources_wait: cover property (
      @(posedge clk) rst_n && head_valid && cpl_valid && piece_valid && rcpl_valid && msix_valid);

endmodule

bind ipn_tx_arbiter ipn_cov_tx_arbiter u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (head_valid),
    .cpl_valid  (cpl_valid),
    .piece_valid(piece_valid),
    .rcpl_valid (rcpl_valid),
    .msix_valid (msix_valid)
);
