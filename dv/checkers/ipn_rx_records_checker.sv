// Assertions bound into ipn_rx_records

module ipn_rx_records_checker (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] req_count,
    input wire [1:0] req_pushes,
    input wire       req_pop,
    input wire [2:0] cpl_count,
    input wire [1:0] cpl_pushes,
    input wire       cpl_pop,
    input wire       req_head_matches,
    input wire       cpl_head_matches
);

  localparam int FIFO_DEPTH = 4;

  // Failures are counted so that a testbench can refuse to pass
  int failures = 0;

  // Overflow and underflow
  a_req_fifo_overflow:
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, req_count} + {2'd0, req_pushes} - {3'd0, req_pop}) <= FIFO_DEPTH)
  else begin
    failures++;
    $error("a_req_fifo_overflow");
  end
  a_req_fifo_underflow:
  assert property (@(posedge clk) disable iff (!rst_n) req_pop |-> req_count != 3'd0)
  else begin
    failures++;
    $error("a_req_fifo_underflow");
  end
  a_cpl_fifo_overflow:
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, cpl_count} + {2'd0, cpl_pushes} - {3'd0, cpl_pop}) <= FIFO_DEPTH)
  else begin
    failures++;
    $error("a_cpl_fifo_overflow");
  end
  a_cpl_fifo_underflow:
  assert property (@(posedge clk) disable iff (!rst_n) cpl_pop |-> cpl_count != 3'd0)
  else begin
    failures++;
    $error("a_cpl_fifo_underflow");
  end

  // The head register holds the FIFO entry at the read pointer
  a_req_head_register:
  assert property (@(posedge clk) disable iff (!rst_n) req_count != 3'd0 |-> req_head_matches)
  else begin
    failures++;
    $error("a_req_head_register");
  end

  a_cpl_head_register:
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count != 3'd0 |-> cpl_head_matches)
  else begin
    failures++;
    $error("a_cpl_head_register");
  end

  // A record waits for its last row for one cycle at most
  a_record_wait:
  assert property (@(posedge clk) disable iff (!rst_n)
      (rst_n && req_count != 3'd0 && !req_pop) |=> req_pop || !rst_n)
  else begin
    failures++;
    $error("a_record_wait");
  end

endmodule

bind ipn_rx_records ipn_rx_records_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_count       (req_count_reg),
    .req_pushes      (req_pushes),
    .req_pop         (req_pop),
    .cpl_count       (cpl_count_reg),
    .cpl_pushes      (cpl_pushes),
    .cpl_pop         (cpl_pop),
    .req_head_matches(req_head_reg == req_fifo_reg[req_rd_ptr_reg*RecWidth+:RecWidth]),
    .cpl_head_matches(cpl_head_reg == cpl_fifo_reg[cpl_rd_ptr_reg*CplRecWidth+:CplRecWidth])
);
