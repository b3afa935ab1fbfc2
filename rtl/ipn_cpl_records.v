// Parser records of the completions in intake, kept in arrival order until their commit.
// The i-th oldest completion in the context list owns the i-th record, and the parent
// keeps the count because it compares it with the length of the context list.

`include "ipn_defs.vh"

module ipn_cpl_records #(
    parameter integer DEPTH_W  = 3,
    parameter integer HEADER_W = 96
) (
    input wire clk,
    input wire rst_n,

    input wire                  push,
    input wire [  HEADER_W-1:0] push_header,
    input wire                  push_poisoned,
    input wire                  push_malformed,
    input wire [`IPN_SEQ_W-1:0] push_stamp,
    input wire                  pop,
    input wire [     DEPTH_W:0] count,

    output wire                      head_malformed,
    output wire                      head_poisoned,
    output wire [    `IPN_SEQ_W-1:0] head_stamp,
    output wire [      HEADER_W-1:0] head_header,
    // Malformed bits of the held records, oldest first
    output wire [(1 << DEPTH_W)-1:0] aged_malformed
);

  localparam integer Depth = 1 << DEPTH_W;
  localparam integer RecordW = HEADER_W + 2 + `IPN_SEQ_W;

  integer i;

  reg [RecordW-1:0] fifo_reg[0:Depth-1];
  reg [DEPTH_W-1:0] head_reg;
  reg [DEPTH_W-1:0] tail_reg;
  reg [Depth-1:0] head_onehot_reg;
  wire [RecordW-3:0] head_fields = fifo_reg[head_reg][RecordW-1:2];
  reg [Depth-1:0] malformed_bits;
  reg [Depth-1:0] poisoned_bits;
  reg [Depth-1:0] aged;

  always @(*) begin
    for (i = 0; i < Depth; i = i + 1) begin
      malformed_bits[i] = fifo_reg[i][0];
      poisoned_bits[i]  = fifo_reg[i][1];
      aged[i]           = (i < count) && fifo_reg[head_reg+i[DEPTH_W-1:0]][0];
    end
  end

  // The commit decides on the oldest record's malformed bit, so it comes from a register
  // loaded with the bit of the next oldest record, or of the record being written there.
  reg head_malformed_reg;
  wire [Depth-1:0] after_onehot = {head_onehot_reg[Depth-2:0], head_onehot_reg[Depth-1]};
  wire [DEPTH_W-1:0] head_after = head_reg + {{(DEPTH_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (pop) begin
      head_malformed_reg <= (push && tail_reg == head_after) ? push_malformed :
          |(malformed_bits & after_onehot);
    end else begin
      head_malformed_reg <= (push && tail_reg == head_reg) ? push_malformed :
          |(malformed_bits & head_onehot_reg);
    end
  end

  assign head_malformed = head_malformed_reg;
  assign head_poisoned  = |(poisoned_bits & head_onehot_reg);
  assign head_stamp     = head_fields[0+:`IPN_SEQ_W];
  assign head_header    = head_fields[RecordW-3-:HEADER_W];
  assign aged_malformed = aged;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= {DEPTH_W{1'b0}};
      head_onehot_reg <= {{(Depth - 1) {1'b0}}, 1'b1};
      tail_reg        <= {DEPTH_W{1'b0}};
    end else begin
      if (pop) begin
        head_onehot_reg <= after_onehot;
      end
      tail_reg <= tail_reg + {{(DEPTH_W - 1) {1'b0}}, push};
      head_reg <= head_reg + {{(DEPTH_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_reg[tail_reg] <= {push_header, push_stamp, push_poisoned, push_malformed};
    end
  end

endmodule
