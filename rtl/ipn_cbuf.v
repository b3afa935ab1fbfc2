// Completion buffer of one read path: 32 KB in even and odd banks of 64-byte rows.
// Intake writes at most one row per bank in a cycle, so a beat that straddles two rows
// lands in one cycle. The builder of the requester port reads one row per cycle.

`include "ipn_defs.vh"

module ipn_cbuf (
    input wire clk,

    input wire                       even_wr_en,
    input wire [`IPN_CBUF_ROW_W-2:0] even_wr_addr,
    input wire [    `IPN_DATA_W-1:0] even_wr_data,
    input wire                       odd_wr_en,
    input wire [`IPN_CBUF_ROW_W-2:0] odd_wr_addr,
    input wire [    `IPN_DATA_W-1:0] odd_wr_data,

    input  wire                       rd_en,
    input  wire [`IPN_CBUF_ROW_W-1:0] rd_row,
    output wire [    `IPN_DATA_W-1:0] rd_data
);

  localparam integer BankRows = `IPN_CBUF_ROWS / 2;

  reg                    rd_odd_reg;
  wire [`IPN_DATA_W-1:0] even_rd_data;
  wire [`IPN_DATA_W-1:0] odd_rd_data;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_odd_reg <= rd_row[0];
    end
  end

  ipn_ram_1r1w #(
      .DEPTH(BankRows),
      .WIDTH(`IPN_DATA_W)
  ) u_even (
      .clk    (clk),
      .wr_en  (even_wr_en),
      .wr_addr(even_wr_addr),
      .wr_data(even_wr_data),
      .rd_en  (rd_en & ~rd_row[0]),
      .rd_addr(rd_row[`IPN_CBUF_ROW_W-1:1]),
      .rd_data(even_rd_data)
  );

  ipn_ram_1r1w #(
      .DEPTH(BankRows),
      .WIDTH(`IPN_DATA_W)
  ) u_odd (
      .clk    (clk),
      .wr_en  (odd_wr_en),
      .wr_addr(odd_wr_addr),
      .wr_data(odd_wr_data),
      .rd_en  (rd_en & rd_row[0]),
      .rd_addr(rd_row[`IPN_CBUF_ROW_W-1:1]),
      .rd_data(odd_rd_data)
  );

  assign rd_data = rd_odd_reg ? odd_rd_data : even_rd_data;

endmodule
