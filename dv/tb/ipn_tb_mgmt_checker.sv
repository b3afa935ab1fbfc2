// AXI4-Lite handshakes and fixed latencies of the management port
module ipn_tb_mgmt_checker (
    input logic clk,
    ipn_mgmt_if mgmt
);
  logic write_accept;
  logic read_accept;
  logic read_pending = 1'b0;
  // Reset in the last cycle, and in either of the last two. Properties that compare cycles
  // start only once these are low, because a reset of one cycle changes the state they look
  // back on.
  logic reset_past = 1'b0;
  logic reset_past2 = 1'b0;

  assign write_accept = mgmt.awvalid && mgmt.awready && mgmt.wvalid && mgmt.wready;
  assign read_accept  = mgmt.arvalid && mgmt.arready;

  always @(posedge clk) begin
    reset_past  <= !mgmt.rst_n;
    reset_past2 <= !mgmt.rst_n || reset_past;
    if (!mgmt.rst_n) read_pending <= 1'b0;
    else if (read_accept) read_pending <= 1'b1;
    else if (mgmt.rvalid && mgmt.rready) read_pending <= 1'b0;
  end

  // Writes
  aw_with_w :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      mgmt.awvalid && mgmt.awready |-> mgmt.wvalid && mgmt.wready);
  w_with_aw :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      mgmt.wvalid && mgmt.wready |-> mgmt.awvalid && mgmt.awready);
  write_taken_when_free :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      mgmt.awvalid && mgmt.wvalid && !mgmt.bvalid |-> mgmt.awready && mgmt.wready);
  write_not_taken_while_pending :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      mgmt.bvalid && !mgmt.bready |-> !write_accept);
  bvalid_next_cycle :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n) write_accept |=> mgmt.bvalid);
  bvalid_only_after_write :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      !reset_past && $rose(mgmt.bvalid) |-> $past(write_accept));
  b_stable :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      !reset_past && mgmt.bvalid && !mgmt.bready |=> mgmt.bvalid && $stable(mgmt.bresp));

  // Reads
  read_taken_when_free :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      mgmt.arvalid && !read_pending |-> mgmt.arready);
  read_not_taken_while_pending :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      read_accept |-> !read_pending || (mgmt.rvalid && mgmt.rready));
  rvalid_two_cycles :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      read_accept |=> !mgmt.rvalid ##1 mgmt.rvalid);
  rvalid_only_after_read :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      !reset_past2 && $rose(mgmt.rvalid) |-> $past(read_accept, 2));
  r_stable :
  assert property (@(posedge clk) disable iff (!mgmt.rst_n)
      !reset_past && mgmt.rvalid && !mgmt.rready |=> mgmt.rvalid && $stable(mgmt.rdata) &&
      $stable(mgmt.rresp));

  // Ready low in reset
  ready_low_in_reset :
  assert property (@(posedge clk) !mgmt.rst_n |-> !mgmt.awready && !mgmt.wready && !mgmt.arready);

  // Nothing is answered in reset
  quiet_in_reset :
  assert property (@(posedge clk) !mgmt.rst_n && reset_past |->
      !mgmt.bvalid && !mgmt.rvalid);
endmodule
