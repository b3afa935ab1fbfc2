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
  reg  [Depth-1:0] read_sel_reg;
  reg  [      1:0] write_ptr_reg;
  reg  [WIDTH-1:0] entry_reg     [0:Depth-1];
  wire             push;
  wire [Depth-1:0] next_sel;
  wire [      1:0] write_next;

  // Ready depends on our own count alone, so it never waits for the grant
  assign push_ready = rst_n && (count_reg != Depth[1:0]);
  assign push = push_valid && push_ready;
  assign next_sel = {read_sel_reg[Depth-2:0], read_sel_reg[Depth-1]};
  assign write_next = (write_ptr_reg == Depth[1:0] - 2'd1) ? 2'd0 : write_ptr_reg + 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= 2'd0;
      read_sel_reg  <= {{(Depth - 1) {1'b0}}, 1'b1};
      write_ptr_reg <= 2'd0;
    end else begin
      count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
      if (pop) begin
        read_sel_reg <= next_sel;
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

  // The reads select with a one-hot pointer, so they never pass the three entries and
  // take two gate levels
  function automatic [WIDTH-1:0] select_entry(
      input reg [Depth-1:0] select, input reg [WIDTH-1:0] entry0, input reg [WIDTH-1:0] entry1,
      input reg [WIDTH-1:0] entry2);
    begin
      select_entry = ({WIDTH{select[0]}} & entry0) | ({WIDTH{select[1]}} & entry1) |
          ({WIDTH{select[2]}} & entry2);
    end
  endfunction

  assign head_valid = count_reg != 2'd0;
  assign next_valid = count_reg > 2'd1;
  assign head_data  = select_entry(read_sel_reg, entry_reg[0], entry_reg[1], entry_reg[2]);
  assign next_data  = select_entry(next_sel, entry_reg[0], entry_reg[1], entry_reg[2]);

endmodule
