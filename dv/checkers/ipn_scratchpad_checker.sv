// Assertions for ipn_scratchpad

`include "ipn_defs.vh"

module ipn_scratchpad_checker (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                host_scratch_wr_valid,
    input logic [$clog2(`IPN_SCRATCHPADS)-1:0] host_scratch_wr_index,
    input logic [                        63:0] host_scratch_wr_data,
    input logic [                         7:0] host_scratch_wr_be,
    input logic                                secure_scratch_wr_valid,
    input logic [$clog2(`IPN_SCRATCHPADS)-1:0] secure_scratch_wr_index,
    input logic [                        63:0] secure_scratch_wr_data,
    input logic [                         7:0] secure_scratch_wr_be,
    input logic [     `IPN_SCRATCHPADS*32-1:0] scratch_rd_data
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  localparam integer Scratchpads = `IPN_SCRATCHPADS;

  // The value every byte must hold after this cycle's writes
  function automatic logic [Scratchpads*32-1:0] after_writes(
      input logic [Scratchpads*32-1:0] words, input logic host_valid, input int host_index,
      input logic [63:0] host_data, input logic [7:0] host_be, input logic secure_valid,
      input int secure_index, input logic [63:0] secure_data, input logic [7:0] secure_be);
    logic [Scratchpads*32-1:0] result;
    result = words;
    for (int lane = 0; lane < 8; lane++) begin
      int host_byte = 4 * host_index + lane;
      if (host_valid && host_be[lane]) result[8*host_byte+:8] = host_data[8*lane+:8];
    end
    for (int lane = 0; lane < 8; lane++) begin
      int secure_byte = 4 * secure_index + lane;
      if (secure_valid && secure_be[lane]) result[8*secure_byte+:8] = secure_data[8*lane+:8];
    end
    return result;
  endfunction

  // Two-DW writes start on an even word and stay inside the scratchpads
  a_host_pair_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_scratch_wr_valid && (host_scratch_wr_be[7:4] != 4'd0) |->
      !host_scratch_wr_index[0] && (host_scratch_wr_index < Scratchpads - 1));

  a_secure_pair_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      secure_scratch_wr_valid && (secure_scratch_wr_be[7:4] != 4'd0) |->
      !secure_scratch_wr_index[0] && (secure_scratch_wr_index < Scratchpads - 1));

  // Written bytes take the writer's value, the secure side's when both write
  a_write_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |=> scratch_rd_data == $past(
      after_writes(
          scratch_rd_data,
          host_scratch_wr_valid,
          int'(host_scratch_wr_index),
          host_scratch_wr_data,
          host_scratch_wr_be,
          secure_scratch_wr_valid,
          int'(secure_scratch_wr_index),
          secure_scratch_wr_data,
          secure_scratch_wr_be
      )
  ));

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> scratch_rd_data == '0);

endmodule

bind ipn_scratchpad ipn_scratchpad_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .host_scratch_wr_valid  (host_scratch_wr_valid),
    .host_scratch_wr_index  (host_scratch_wr_index),
    .host_scratch_wr_data   (host_scratch_wr_data),
    .host_scratch_wr_be     (host_scratch_wr_be),
    .secure_scratch_wr_valid(secure_scratch_wr_valid),
    .secure_scratch_wr_index(secure_scratch_wr_index),
    .secure_scratch_wr_data (secure_scratch_wr_data),
    .secure_scratch_wr_be   (secure_scratch_wr_be),
    .scratch_rd_data        (scratch_rd_data)
);
