// Three-entry queue of returned completions in front of the egress arbiter.
// Entries stay where they were written and a read pointer picks the head and the entry
// behind it, so the arbiter can check the credits of both a cycle before they issue and
// its grant only moves the pointer, never the entries.

`include "ipn_defs.vh"

module ipn_tx_return_queue #(
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,

    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire             next_valid,
    output wire [WIDTH-1:0] next_data
);

  localparam integer Depth = 3;

  reg  [      1:0] count_reg;
  reg  [      1:0] read_ptr_reg;
  reg  [      1:0] write_ptr_reg;
  reg  [WIDTH-1:0] entry_reg     [0:Depth-1];
  wire             push;
  wire [      1:0] read_next;
  wire [      1:0] write_next;

  // Ready depends on our own count alone, so it never waits for the grant
  assign push_ready = rst_n && (count_reg != Depth[1:0]);
  assign push = push_valid && push_ready;
  assign read_next = (read_ptr_reg == Depth[1:0] - 2'd1) ? 2'd0 : read_ptr_reg + 2'd1;
  assign write_next = (write_ptr_reg == Depth[1:0] - 2'd1) ? 2'd0 : write_ptr_reg + 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= 2'd0;
      read_ptr_reg  <= 2'd0;
      write_ptr_reg <= 2'd0;
    end else begin
      count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
      if (pop) begin
        read_ptr_reg <= read_next;
      end
      if (push) begin
        write_ptr_reg <= write_next;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= push_data;
    end
  end

  assign head_valid = count_reg != 2'd0;
  assign next_valid = count_reg > 2'd1;
  assign head_data  = entry_reg[read_ptr_reg];
  assign next_data  = entry_reg[read_next];

endmodule
