// Cover points bound into ipn_np_hold

module ipn_cov_np_hold (
    input wire clk,
    input wire rst_n,
    input wire full
);

  hold_fifo_full: cover property (@(posedge clk) rst_n && full);

endmodule

bind ipn_np_hold ipn_cov_np_hold u_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .full (full_reg)
);
