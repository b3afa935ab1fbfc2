// FIFO of tags behind ipn_ram_1r1w with the head held in the RAM's read register.
// The RAM is read every cycle at the entry that will be the head in the next cycle. A push
// into that same entry is caught by a bypass register, so the RAM never has to resolve a
// read and a write of one address.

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
  reg                 bypass_valid_reg;
  reg  [   WIDTH-1:0] bypass_data_reg;
  wire [   WIDTH-1:0] ram_data;

  wire                do_pop = pop & (count_reg != {(PtrWidth + 1) {1'b0}});
  wire [PtrWidth-1:0] rd_ptr_next = rd_ptr_reg + {{(PtrWidth - 1) {1'b0}}, do_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg       <= {PtrWidth{1'b0}};
      rd_ptr_reg       <= {PtrWidth{1'b0}};
      count_reg        <= {(PtrWidth + 1) {1'b0}};
      bypass_valid_reg <= 1'b0;
    end else begin
      wr_ptr_reg       <= wr_ptr_reg + {{(PtrWidth - 1) {1'b0}}, push};
      rd_ptr_reg       <= rd_ptr_next;
      count_reg        <= count_reg + {{PtrWidth{1'b0}}, push} - {{PtrWidth{1'b0}}, do_pop};
      bypass_valid_reg <= push & (wr_ptr_reg == rd_ptr_next);
    end
  end

  always @(posedge clk) begin
    bypass_data_reg <= push_data;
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
      .rd_addr(rd_ptr_next),
      .rd_data(ram_data)
  );

  assign head_valid = (count_reg != {(PtrWidth + 1) {1'b0}});
  assign head_data  = bypass_valid_reg ? bypass_data_reg : ram_data;
  assign count      = count_reg;

endmodule
