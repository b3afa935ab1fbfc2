// Small FIFO in flops that takes several entries per cycle and gives one.
// Inputs are taken in index order into consecutive slots, so a lower index counts as the
// earlier event of its cycle. When the queue cannot hold them all, the later inputs are
// refused and push_taken tells which ones got in. A pop of an empty queue does nothing.

`include "ipn_defs.vh"

module ipn_event_queue #(
    parameter integer INPUTS = 2,
    parameter integer DEPTH  = 16,
    parameter integer WIDTH  = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire [      INPUTS-1:0] push_valid,
    input  wire [INPUTS*WIDTH-1:0] push_data,
    output wire [      INPUTS-1:0] push_taken,

    input  wire                   pop,
    output wire                   head_valid,
    output wire [      WIDTH-1:0] head_data,
    output wire [$clog2(DEPTH):0] fill
);

  localparam integer PtrWidth = $clog2(DEPTH);
  localparam integer FillWidth = PtrWidth + 1;
  localparam reg [FillWidth-1:0] Capacity = DEPTH[FillWidth-1:0];

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [PtrWidth-1:0] write_ptr_reg;
  reg [PtrWidth-1:0] read_ptr_reg;
  reg [FillWidth-1:0] fill_reg;

  // Slot of each input
  wire [FillWidth-1:0] space;
  reg [INPUTS-1:0] taken;
  reg [INPUTS*PtrWidth-1:0] target;
  reg [FillWidth-1:0] requested;
  reg [FillWidth-1:0] taken_count;
  integer i;

  assign space = Capacity - fill_reg;

  always @* begin
    requested   = {FillWidth{1'b0}};
    taken_count = {FillWidth{1'b0}};
    for (i = 0; i < INPUTS; i = i + 1) begin
      taken[i] = push_valid[i] && (requested < space);
      target[i*PtrWidth+:PtrWidth] = write_ptr_reg + requested[PtrWidth-1:0];
      requested = requested + {{PtrWidth{1'b0}}, push_valid[i]};
      taken_count = taken_count + {{PtrWidth{1'b0}}, taken[i]};
    end
  end

  // Pointers
  wire do_pop;

  assign do_pop = pop && (fill_reg != {FillWidth{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PtrWidth{1'b0}};
      read_ptr_reg  <= {PtrWidth{1'b0}};
      fill_reg      <= {FillWidth{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + taken_count[PtrWidth-1:0];
      read_ptr_reg  <= read_ptr_reg + {{(PtrWidth - 1) {1'b0}}, do_pop};
      fill_reg      <= fill_reg + taken_count - {{PtrWidth{1'b0}}, do_pop};
    end
  end

  // Storage
  always @(posedge clk) begin
    for (i = 0; i < INPUTS; i = i + 1) begin
      if (taken[i]) begin
        storage[target[i*PtrWidth+:PtrWidth]] <= push_data[i*WIDTH+:WIDTH];
      end
    end
  end

  assign push_taken = taken;
  assign head_valid = (fill_reg != {FillWidth{1'b0}});
  assign head_data  = storage[read_ptr_reg];
  assign fill       = fill_reg;

endmodule
