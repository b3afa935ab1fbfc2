// Protocol checks at one port of ipn_top
module ipn_tb_port_checker (
    input logic clk,
    ipn_port_if port,
    // A commit that makes this port the one-way sender is pending, up to the cycle before
    // its flip
    input logic entry_pending
);
  logic in_reset;
  // Reset in the last cycle. Properties that compare cycles start only once it is low,
  // because a reset of one cycle changes the state they look back on.
  logic in_reset_past = 1'b0;
  logic tx_open = 1'b0;
  logic tx_poison_seen = 1'b0;
  logic err_open = 1'b0;

  assign in_reset = !port.glob_rst_n || !port.rst_n;

  function automatic logic last_beat_ok(logic [63:0] valid);
    int count = $countones(valid);
    return valid != 0 && ((valid & (valid + 64'd1)) == 0) && count % 4 == 0;
  endfunction

  always @(posedge clk) begin
    in_reset_past <= in_reset;
    if (in_reset) begin
      tx_open <= 1'b0;
      tx_poison_seen <= 1'b0;
    end else if (port.tx_valid && port.tx_ready) begin
      tx_open <= !port.tx_eop;
      tx_poison_seen <= !port.tx_eop && (tx_poison_seen || port.tx_poison);
    end
  end

  // Ready follows the reset inputs in the same cycle. Out of reset it may only fall while the
  // new sender's entry waits for its own register writes, and it is high again in the flip
  // cycle. The other outputs are quiet from the cycle after the first edge of a reset, when
  // the reset state shows.
  rx_ready_out_of_reset :
  assert property (@(posedge clk) !in_reset && !entry_pending |-> port.rx_ready);
  rx_ready_in_reset :
  assert property (@(posedge clk) in_reset |-> !port.rx_ready);
  tx_quiet_in_reset :
  assert property (@(posedge clk) in_reset && in_reset_past |-> !port.tx_valid && !port.err_valid);
  release_quiet_in_reset :
  assert property (@(posedge clk) in_reset && in_reset_past |->
      port.release_ph == 0 && port.release_pd == 0 && port.release_nph == 0 &&
      port.release_npd == 0);

  // Initial credits
  init_credits :
  assert property (@(posedge clk) port.glob_rst_n |->
      port.init_ph == 12'd64 && port.init_pd == 16'd1024 && port.init_nph == 12'd32 &&
      port.init_npd == 16'd32 && port.init_cplh == 12'd0 && port.init_cpld == 16'd0);

  // TX stream
  tx_stable_while_stalled :
  assert property (@(posedge clk) disable iff (in_reset)
      !in_reset_past && port.tx_valid && !port.tx_ready |=>
      port.tx_valid && $stable(port.tx_data) &&
      $stable(port.tx_sop) && $stable(port.tx_eop) && $stable(port.tx_byte_valid));
  tx_poison_never_falls_while_stalled :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && !port.tx_ready && port.tx_poison |=> port.tx_poison);
  tx_sop_outside_tlp :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && !tx_open |-> port.tx_sop);
  tx_no_sop_inside_tlp :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && tx_open |-> !port.tx_sop);
  tx_no_gap_inside_tlp :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && port.tx_ready && !port.tx_eop |=> port.tx_valid);
  tx_byte_valid_full :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && !port.tx_eop |-> &port.tx_byte_valid);
  tx_byte_valid_last :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && port.tx_eop |-> last_beat_ok(port.tx_byte_valid));
  tx_poison_held :
  assert property (@(posedge clk) disable iff (in_reset)
      port.tx_valid && tx_poison_seen |-> port.tx_poison);

  // Error requests
  err_stable_while_stalled :
  assert property (@(posedge clk) disable iff (in_reset)
      !in_reset_past && port.err_valid && !port.err_ready |=>
      port.err_valid && $stable(port.err_type) &&
      $stable(port.err_header));
  err_type_known :
  assert property (@(posedge clk) disable iff (in_reset)
      port.err_valid |-> port.err_type inside {5'd12, 5'd14, 5'd15, 5'd16, 5'd17, 5'd18, 5'd20,
                                              5'd22});
endmodule
