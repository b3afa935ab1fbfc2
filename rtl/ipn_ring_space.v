// Ring space of the tracker: the issue, return and retire pointers, the free granules and
// ring slots, and the retire decision at the head. A piece retires once its tag is free and
// the builder has sent every completion the return engine planned for it. A flag tells
// whether fewer entries are in use than the short tag class allows.

`include "ipn_defs.vh"

module ipn_ring_space (
    input wire clk,
    input wire rst_n,

    input wire                                 alloc_valid,
    input wire                                 alloc_piece,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,

    input wire                         close_valid,
    input wire [`IPN_RCPL_COUNT_W-1:0] close_mark,
    input wire [`IPN_RCPL_COUNT_W-1:0] sent_count,

    // Entries at the retire pointer and behind it
    input wire                                 retire_tag_held,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] retire_next_granules,
    input wire [        `IPN_RCPL_COUNT_W-1:0] retire_next_mark,

    output wire [    `IPN_PIECE_W:0] tail_ptr,
    output wire [    `IPN_PIECE_W:0] return_ptr,
    output wire [    `IPN_PIECE_W:0] retire_ptr,
    output wire [`IPN_GRANULE_W-1:0] gran_tail,
    output wire                      retire,
    output wire [  `IPN_GRANULE_W:0] free_granules,
    output wire [    `IPN_PIECE_W:0] free_pieces,
    output wire                      short_room
);

  localparam integer IndexW = `IPN_PIECE_W;
  localparam reg [IndexW:0] RingSize = `IPN_PIECES;
  localparam reg [`IPN_GRANULE_W:0] GranuleCount = `IPN_GRANULES;
  localparam integer GranulePadW = `IPN_GRANULE_W + 1 - `IPN_MAX_PIECE_GRANULES_W;
  // Free slots at the short class's cap, and that number plus one
  localparam reg [IndexW:0] ShortFree =
      (`IPN_PIECES_SHORT < `IPN_PIECES) ? `IPN_PIECES - `IPN_PIECES_SHORT : 0;
  localparam reg [IndexW:0] ShortFreeAfterIssue =
      (`IPN_PIECES_SHORT < `IPN_PIECES) ? `IPN_PIECES - `IPN_PIECES_SHORT + 1 : 1;

  // Ring pointers, one wrap bit above the index
  reg [IndexW:0] tail_reg;
  reg [IndexW:0] return_reg;
  reg [IndexW:0] retire_reg;
  reg [`IPN_GRANULE_W:0] gran_tail_reg;
  reg [`IPN_GRANULE_W:0] free_granules_reg;
  reg [IndexW:0] free_pieces_reg;
  reg short_room_reg;
  wire [IndexW-1:0] tail_index = tail_reg[IndexW-1:0];
  wire [IndexW-1:0] return_index = return_reg[IndexW-1:0];
  wire [IndexW-1:0] retire_index = retire_reg[IndexW-1:0];
  wire [IndexW-1:0] retire_index_next = retire_index + 1'b1;

  // Retire at the head
  // The close mark and the granules of the piece at the retire pointer are kept in
  // registers, loaded from the entry that the pointer will show next, so the retire decision
  // and the free count start from registers.
  reg [`IPN_RCPL_COUNT_W-1:0] retire_mark_reg;
  reg [`IPN_MAX_PIECE_GRANULES_W-1:0] retire_granules_reg;
  wire retire_ready = (retire_reg != return_reg) & ~retire_tag_held;
  wire [`IPN_RCPL_COUNT_W-1:0] unsent = retire_mark_reg - sent_count;
  assign retire = retire_ready &
      ((unsent == {`IPN_RCPL_COUNT_W{1'b0}}) | unsent[`IPN_RCPL_COUNT_W-1]);
  wire [`IPN_RCPL_COUNT_W-1:0] mark_at_next = (close_valid && return_index == retire_index_next) ?
      close_mark : retire_next_mark;
  wire [`IPN_RCPL_COUNT_W-1:0] mark_at_same = (close_valid && return_index == retire_index) ?
      close_mark : retire_mark_reg;
  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] granules_at_next =
      (alloc_valid && tail_index == retire_index_next) ? alloc_granules :
      retire_next_granules;
  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] granules_at_same =
      (alloc_valid && tail_index == retire_index) ? alloc_granules : retire_granules_reg;

  always @(posedge clk) begin
    retire_mark_reg     <= retire ? mark_at_next : mark_at_same;
    retire_granules_reg <= retire ? granules_at_next : granules_at_same;
  end

  // Free counts
  // The four outcomes of this cycle's issue and retirement are summed beside the retire
  // decision and picked by it at the end.
  wire [`IPN_GRANULE_W:0] granules_in = {{GranulePadW{1'b0}}, alloc_granules};
  wire [`IPN_GRANULE_W:0] granules_out = {{GranulePadW{1'b0}}, retire_granules_reg};
  wire [`IPN_GRANULE_W:0] free_after_out = free_granules_reg + granules_out;
  wire [`IPN_GRANULE_W:0] free_after_in = free_granules_reg - granules_in;
  wire [`IPN_GRANULE_W:0] free_after_both = free_after_out - granules_in;
  wire [IndexW:0] pieces_after_out = free_pieces_reg + {{IndexW{1'b0}}, 1'b1};
  wire [IndexW:0] pieces_after_in = free_pieces_reg - {{IndexW{1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg          <= {(IndexW + 1) {1'b0}};
      return_reg        <= {(IndexW + 1) {1'b0}};
      retire_reg        <= {(IndexW + 1) {1'b0}};
      gran_tail_reg     <= {(`IPN_GRANULE_W + 1) {1'b0}};
      free_granules_reg <= GranuleCount;
      free_pieces_reg   <= RingSize;
      short_room_reg    <= 1'b1;
    end else begin
      if (alloc_valid) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (alloc_piece) begin
        gran_tail_reg <= gran_tail_reg + granules_in;
      end
      if (close_valid) begin
        return_reg <= return_reg + 1'b1;
      end
      if (retire) begin
        retire_reg <= retire_reg + 1'b1;
      end
      case ({
        alloc_piece, retire
      })
        2'b01:   free_granules_reg <= free_after_out;
        2'b10:   free_granules_reg <= free_after_in;
        2'b11:   free_granules_reg <= free_after_both;
        default: free_granules_reg <= free_granules_reg;
      endcase
      case ({
        alloc_valid, retire
      })
        2'b01:   free_pieces_reg <= pieces_after_out;
        2'b10:   free_pieces_reg <= pieces_after_in;
        default: free_pieces_reg <= free_pieces_reg;
      endcase
      // Entries in use under the short class's cap
      case ({
        alloc_valid, retire
      })
        2'b01:   short_room_reg <= free_pieces_reg >= ShortFree;
        2'b10:   short_room_reg <= free_pieces_reg > ShortFreeAfterIssue;
        default: short_room_reg <= free_pieces_reg > ShortFree;
      endcase
    end
  end

  assign tail_ptr      = tail_reg;
  assign return_ptr    = return_reg;
  assign retire_ptr    = retire_reg;
  assign gran_tail     = gran_tail_reg[`IPN_GRANULE_W-1:0];
  assign free_granules = free_granules_reg;
  assign free_pieces   = free_pieces_reg;
  assign short_room    = short_room_reg;

endmodule
