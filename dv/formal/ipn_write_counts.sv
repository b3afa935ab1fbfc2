// Posted writes counted for the order harnesses: arrivals up to the queue's size,
// retirements in order, and a flush that drops everything queued

module ipn_write_counts #(
    parameter integer SeqW = 8,
    parameter integer Entries = 4
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            write_arrives,
    input  wire            write_retires,
    input  wire            queue_flush,
    output reg  [SeqW-1:0] arrival_count,
    output reg  [SeqW-1:0] retire_count,
    output wire [SeqW-1:0] queued
);

  assign queued = arrival_count - retire_count;

  always @* begin
    if (write_retires) begin
      assume (queued != 0);
    end
    if (write_arrives) begin
      assume (queued < Entries);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_count <= 0;
      retire_count  <= 0;
    end else begin
      arrival_count <= arrival_count + {{(SeqW - 1) {1'b0}}, write_arrives};
      if (queue_flush) begin
        retire_count <= arrival_count + {{(SeqW - 1) {1'b0}}, write_arrives};
      end else begin
        retire_count <= retire_count + {{(SeqW - 1) {1'b0}}, write_retires};
      end
    end
  end
endmodule
