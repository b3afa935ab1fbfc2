// Completion buffer of the sender's reads on two copies: once the builder stops reading,
// the read data holds whatever the receiver's completions write

`include "ipn_defs.vh"

module ipn_cbuf_hold_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,

    // Cycle from which the builder reads nothing, and the cycle the mode goes live
    input wire enter,
    input wire go_live,

    // Builder's reads, shared by both copies
    input wire                       rd_en,
    input wire [`IPN_CBUF_ROW_W-1:0] rd_row,

    // Intake's writes, which follow the receiver's completions: each copy has its own once
    // the mode is live
    input wire [                1:0] even_wr_en,
    input wire [`IPN_CBUF_ROW_W-2:0] even_wr_addr_a,
    input wire [`IPN_CBUF_ROW_W-2:0] even_wr_addr_b,
    input wire [    `IPN_DATA_W-1:0] even_wr_data_a,
    input wire [    `IPN_DATA_W-1:0] even_wr_data_b,
    input wire [                1:0] odd_wr_en,
    input wire [`IPN_CBUF_ROW_W-2:0] odd_wr_addr_a,
    input wire [`IPN_CBUF_ROW_W-2:0] odd_wr_addr_b,
    input wire [    `IPN_DATA_W-1:0] odd_wr_data_a,
    input wire [    `IPN_DATA_W-1:0] odd_wr_data_b
);

  localparam integer BankRows = `IPN_CBUF_ROWS / 2;

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;

  // No read from the chosen cycle on, and the mode live from a later one
  reg quiet_reg;
  reg live_reg;
  wire quiet = quiet_reg || enter;

  always @(posedge clk) begin
    if (!started_reg) begin
      quiet_reg <= 1'b0;
      live_reg  <= 1'b0;
    end else begin
      quiet_reg <= quiet;
      live_reg  <= live_reg || (go_live && quiet);
    end
  end

  always @* begin
    if (quiet) begin
      assume (!rd_en);
    end
    if (!live_reg) begin
      assume (even_wr_en[0] == even_wr_en[1] && even_wr_addr_a == even_wr_addr_b &&
              even_wr_data_a == even_wr_data_b && odd_wr_en[0] == odd_wr_en[1] &&
              odd_wr_addr_a == odd_wr_addr_b && odd_wr_data_a == odd_wr_data_b);
    end
  end

  wire [`IPN_DATA_W-1:0] rd_data_a;
  wire [`IPN_DATA_W-1:0] rd_data_b;

  // Read registers, and before the chosen cycle every row, equal in both copies
  wire read_equal = (a.rd_odd_reg == b.rd_odd_reg) &&
      (a.u_even.g_flops.rd_data_reg == b.u_even.g_flops.rd_data_reg) &&
      (a.u_odd.g_flops.rd_data_reg == b.u_odd.g_flops.rd_data_reg);
  reg rows_equal;
  integer row;

  always @* begin
    rows_equal = 1'b1;
    for (row = 0; row < BankRows; row = row + 1) begin
      rows_equal = rows_equal && (a.u_even.g_flops.storage[row] == b.u_even.g_flops.storage[row]) &&
          (a.u_odd.g_flops.storage[row] == b.u_odd.g_flops.storage[row]);
    end
  end

  // Both runs share their history up to the flip
  always @* begin
    if (!started_reg) begin
      assume (read_equal && rows_equal && !quiet_reg && !live_reg);
    end
  end

  always @(posedge clk) begin
    if (INVARIANTS != 0) begin
      assert (read_equal);
      assert (!live_reg || quiet_reg);
      assert (quiet_reg || rows_equal);
    end
    if (started_reg && live_reg) begin
      a_read_held : assert (rd_data_a == rd_data_b);
    end
  end

  ipn_cbuf a (
      .clk         (clk),
      .even_wr_en  (even_wr_en[0]),
      .even_wr_addr(even_wr_addr_a),
      .even_wr_data(even_wr_data_a),
      .odd_wr_en   (odd_wr_en[0]),
      .odd_wr_addr (odd_wr_addr_a),
      .odd_wr_data (odd_wr_data_a),
      .rd_en       (rd_en),
      .rd_row      (rd_row),
      .rd_data     (rd_data_a)
  );

  ipn_cbuf b (
      .clk         (clk),
      .even_wr_en  (even_wr_en[1]),
      .even_wr_addr(even_wr_addr_b),
      .even_wr_data(even_wr_data_b),
      .odd_wr_en   (odd_wr_en[1]),
      .odd_wr_addr (odd_wr_addr_b),
      .odd_wr_data (odd_wr_data_b),
      .rd_en       (rd_en),
      .rd_row      (rd_row),
      .rd_data     (rd_data_b)
  );

endmodule
