// Cover points bound into ipn_cpl_timeout

module ipn_cov_timeout (
    input wire clk,
    input wire rst_n,
    input wire timeout_armed,
    input wire walk_busy
);

  // The piece at the walker has expired, but a completion for it is in intake and wins
  cpl_in_timeout_cycle: cover property (@(posedge clk) rst_n && timeout_armed && walk_busy);

endmodule

bind ipn_cpl_timeout ipn_cov_timeout u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .timeout_armed(waiting && expired_reg && (expired_at_reg == walk_reg)),
    .walk_busy    (walk_busy)
);
