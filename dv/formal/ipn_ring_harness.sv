// Ring space proof: no completion buffer granule is reserved for two live pieces

`include "ipn_defs.vh"

module ipn_ring_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                                 alloc_valid,
    input wire                                 alloc_dead,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    input wire                                 close_valid,
    input wire [        `IPN_RCPL_COUNT_W-1:0] close_mark,
    input wire [        `IPN_RCPL_COUNT_W-1:0] sent_count,
    input wire                                 retire_tag_held
);

  localparam integer Pieces = `IPN_PIECES;
  localparam integer IndexW = `IPN_PIECE_W;
  localparam integer Granules = `IPN_GRANULES;
  localparam integer GranuleW = `IPN_GRANULE_W;
  localparam integer CountW = `IPN_MAX_PIECE_GRANULES_W;
  localparam integer ShortCap = (`IPN_PIECES_SHORT < Pieces) ? `IPN_PIECES_SHORT : Pieces;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire [IndexW:0] tail_ptr;
  wire [IndexW:0] return_ptr;
  wire [IndexW:0] retire_ptr;
  wire [GranuleW-1:0] gran_tail;
  wire retire;
  wire [GranuleW:0] free_granules;
  wire [IndexW:0] free_pieces;
  wire short_room;

  wire [IndexW-1:0] tail_index = tail_ptr[IndexW-1:0];
  wire [IndexW-1:0] retire_index = retire_ptr[IndexW-1:0];
  wire [IndexW-1:0] retire_next_index = retire_index + 1'b1;
  wire [IndexW:0] used = tail_ptr - retire_ptr;
  wire alloc_piece = alloc_valid & ~alloc_dead;

  // Splitter and return engine
  // The splitter issues only with a free ring slot and, for a live piece, with the granules
  // free. A dead piece takes no granules. The return engine closes only issued pieces.
  always @* begin
    if (alloc_valid) begin
      assume (free_pieces != 0);
    end
    if (alloc_piece) begin
      assume ({1'b0, alloc_granules} <= {{(CountW - GranuleW) {1'b0}}, free_granules});
    end
    if (alloc_valid && alloc_dead) begin
      assume (alloc_granules == 0);
    end
    if (close_valid) begin
      assume (return_ptr != tail_ptr);
    end
  end

  // Piece table model: granules and close mark of every slot
  reg [CountW-1:0] count_reg[0:Pieces-1];
  reg [`IPN_RCPL_COUNT_W-1:0] mark_reg[0:Pieces-1];

  always @(posedge clk) begin
    if (alloc_valid) count_reg[tail_index] <= alloc_granules;
    if (close_valid) mark_reg[return_ptr[IndexW-1:0]] <= close_mark;
  end

  // Ghost granule map
  // The oldest live piece starts at the ghost head, and the live pieces follow it without
  // gaps up to the ghost tail. A granule is busy from its piece's issue to its retirement.
  reg [GranuleW-1:0] head_reg;
  reg [GranuleW-1:0] tail_reg;
  reg [Granules-1:0] busy_reg;
  reg [Granules-1:0] busy_next;
  reg clash;
  reg [GranuleW-1:0] granule;
  integer g;

  always @* begin
    busy_next = busy_reg;
    clash = 1'b0;
    for (g = 0; g < Granules; g = g + 1) begin
      granule = head_reg + g[GranuleW-1:0];
      if (retire && (g < count_reg[retire_index])) busy_next[granule] = 1'b0;
    end
    for (g = 0; g < Granules; g = g + 1) begin
      granule = tail_reg + g[GranuleW-1:0];
      if (alloc_piece && (g < alloc_granules)) begin
        if (busy_reg[granule]) clash = 1'b1;
        busy_next[granule] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= 0;
      tail_reg <= 0;
      busy_reg <= 0;
    end else begin
      busy_reg <= busy_next;
      if (retire) head_reg <= head_reg + count_reg[retire_index][GranuleW-1:0];
      if (alloc_piece) tail_reg <= tail_reg + alloc_granules[GranuleW-1:0];
    end
  end

  // Invariants: ring occupancy, the live pieces' granules summed, and the busy map as the
  // range from the ghost head
  integer k;
  integer b;
  reg [IndexW-1:0] slot;
  reg [GranuleW+3:0] live_granules;
  reg [GranuleW-1:0] distance;
  reg busy_ok;
  reg counts_ok;

  always @* begin
    live_granules = 0;
    counts_ok = 1'b1;
    for (k = 0; k < Pieces; k = k + 1) begin
      slot = retire_index + k[IndexW-1:0];
      if ((k < used) && (count_reg[slot] > Granules)) counts_ok = 1'b0;
      if (k < used) live_granules = live_granules + {{(GranuleW + 4 - CountW) {1'b0}}, count_reg[slot]};
    end
    busy_ok = 1'b1;
    for (b = 0; b < Granules; b = b + 1) begin
      distance = b[GranuleW-1:0] - head_reg;
      if (busy_reg[b] != ({4'd0, distance} < live_granules)) busy_ok = 1'b0;
    end
  end

  wire ring_ok = (used <= Pieces) && (return_ptr - retire_ptr <= used) &&
      (free_pieces == Pieces - used);
  wire granules_ok = counts_ok && (live_granules <= Granules) &&
      ({1'b0, free_granules} == Granules - live_granules) && (gran_tail == tail_reg) &&
      (tail_reg == head_reg + live_granules[GranuleW-1:0]) &&
      ((used == 0) || (dut.retire_granules_reg == count_reg[retire_index]));

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (ring_ok);
        assert (granules_ok);
        assert (busy_ok);
      end
      // An issued piece's granules belong to no live piece, not even one retiring now
      a_granules_once : assert (!clash);
      // The short class's room is set exactly while fewer entries are in use than its cap
      a_short_room : assert (short_room == (used < ShortCap));
    end
  end

  ipn_ring_space dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_piece         (alloc_piece),
      .alloc_granules      (alloc_granules),
      .close_valid         (close_valid),
      .close_mark          (close_mark),
      .sent_count          (sent_count),
      .retire_tag_held     (retire_tag_held),
      .retire_next_granules(count_reg[retire_next_index]),
      .retire_next_mark    (mark_reg[retire_next_index]),
      .tail_ptr            (tail_ptr),
      .return_ptr          (return_ptr),
      .retire_ptr          (retire_ptr),
      .gran_tail           (gran_tail),
      .retire              (retire),
      .free_granules       (free_granules),
      .free_pieces         (free_pieces),
      .short_room          (short_room)
  );

endmodule
