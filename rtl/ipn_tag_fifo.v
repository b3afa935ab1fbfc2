// FIFO of tags behind ipn_ram_1r1w with the head held in flops.
// The RAM is read every cycle at the entry behind the head, from the registered read
// pointer alone, so a late pop never reaches the RAM's address. After a pop that entry is
// the new head, and otherwise the head stays in its register. Pushes into either of the
// two entries the RAM cannot show yet are caught by bypass registers.

`include "ipn_defs.vh"

module ipn_tag_fifo #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             push,
    input wire [WIDTH-1:0] push_data,

    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,

    output wire [$clog2(DEPTH):0] count
);

  localparam integer PtrWidth = $clog2(DEPTH);

  reg  [PtrWidth-1:0] wr_ptr_reg;
  reg  [PtrWidth-1:0] rd_ptr_reg;
  reg  [  PtrWidth:0] count_reg;
  reg                 popped_reg;
  reg  [   WIDTH-1:0] head_reg;
  reg                 next_bypass_reg;
  reg  [   WIDTH-1:0] next_bypass_data_reg;
  wire [   WIDTH-1:0] ram_data;
  wire [   WIDTH-1:0] head_now;
  wire [PtrWidth-1:0] next_ptr;

  wire                empty = (count_reg == {(PtrWidth + 1) {1'b0}});
  wire                do_pop = pop & !empty;

  // The entry behind the head, read from registered state only
  assign next_ptr = rd_ptr_reg + {{(PtrWidth - 1) {1'b0}}, 1'b1};

  // After a pop the entry read last cycle is the head, unless it was written in that cycle
  assign head_now = !popped_reg ? head_reg : next_bypass_reg ? next_bypass_data_reg : ram_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {PtrWidth{1'b0}};
      rd_ptr_reg      <= {PtrWidth{1'b0}};
      count_reg       <= {(PtrWidth + 1) {1'b0}};
      popped_reg      <= 1'b0;
      next_bypass_reg <= 1'b0;
    end else begin
      wr_ptr_reg      <= wr_ptr_reg + {{(PtrWidth - 1) {1'b0}}, push};
      rd_ptr_reg      <= rd_ptr_reg + {{(PtrWidth - 1) {1'b0}}, do_pop};
      count_reg       <= count_reg + {{PtrWidth{1'b0}}, push} - {{PtrWidth{1'b0}}, do_pop};
      popped_reg      <= do_pop;
      // the RAM read of this cycle misses a push to the same entry
      next_bypass_reg <= push & (wr_ptr_reg == next_ptr);
    end
  end

  // A push into an empty FIFO lands in the head register directly
  always @(posedge clk) begin
    next_bypass_data_reg <= push_data;
    if (push && empty) begin
      head_reg <= push_data;
    end else begin
      head_reg <= head_now;
    end
  end

  ipn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_data),
      .rd_en  (1'b1),
      .rd_addr(next_ptr),
      .rd_data(ram_data)
  );

  assign head_valid = !empty;
  assign head_data  = head_now;
  assign count      = count_reg;

endmodule
