// Doorbells, MSI-X table and PBA of one side, and the BAR0 read mux of that side.
// Register writes come from the side's translator and rings of the other side from the
// posted queue toward this side. Every unmasked ring bit, or an unmask of a bit whose
// status is set, is an event for the vector of that bit. Owed messages wait in one bit
// per vector and leave one at a time, lowest vector first, while the vector and the
// port allow them. The PBA shows the owed vectors that are masked or blocked.

`include "ipn_defs.vh"

// The unit is the same on both sides, so the side number is not used.
/* verilator lint_off UNUSEDPARAM */
module ipn_doorbell #(
    parameter integer SIDE = 0
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,

    // BAR0 writes from the translator
    input wire                          reg_wr_valid,
    input wire [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset,
    input wire [                  63:0] reg_wr_data,
    input wire [                   7:0] reg_wr_be,

    // rings of the other side
    input wire                      ring_valid,
    input wire [`IPN_DOORBELLS-1:0] ring_bits,

    // BAR0 reads from the local completer
    input  wire                          bar0_rd_valid,
    input  wire [`IPN_BAR0_OFFSET_W-3:0] bar0_rd_offset,
    output wire [                  63:0] bar0_rd_data,

    // scratchpads
    output wire                                scratch_wr_valid,
    output wire [$clog2(`IPN_SCRATCHPADS)-1:0] scratch_wr_index,
    output wire [                        63:0] scratch_wr_data,
    output wire [                         7:0] scratch_wr_be,
    input  wire [     `IPN_SCRATCHPADS*32-1:0] scratch_rd_data,

    // config shadow and mode
    input wire cfg_msix_en,
    input wire cfg_msix_mask,
    input wire cfg_bus_master_en,
    input wire oneway_blocked,

    // MSI-X writes toward the egress arbiter
    output wire                   msix_valid,
    input  wire                   msix_ready,
    output wire [`IPN_ADDR_W-1:0] msix_addr,
    output wire [           31:0] msix_data
);

  localparam integer OffsetWidth = `IPN_BAR0_OFFSET_W - 2;
  localparam integer Doorbells = `IPN_DOORBELLS;
  localparam integer Vectors = `IPN_MSIX_VECTORS;
  localparam integer Scratchpads = `IPN_SCRATCHPADS;
  localparam integer ScratchIndexWidth = $clog2(Scratchpads);
  localparam integer BarPad = 32 - `IPN_BAR0_OFFSET_W;

  localparam integer StatusDw = {{BarPad{1'b0}}, `IPN_BAR0_DB_STATUS} >> 2;
  localparam integer MaskDw = {{BarPad{1'b0}}, `IPN_BAR0_DB_MASK} >> 2;
  localparam integer ScratchDw = {{BarPad{1'b0}}, `IPN_BAR0_SCRATCH} >> 2;
  localparam integer TableDw = {{BarPad{1'b0}}, `IPN_BAR0_MSIX_TABLE} >> 2;
  localparam integer PbaDw = {{BarPad{1'b0}}, `IPN_BAR0_MSIX_PBA} >> 2;

  // The table has four DWs per entry and the PBA one QW, as in the MSI-X capability
  localparam integer TableDws = 4 * Vectors;
  localparam integer TableIndexWidth = $clog2(TableDws);
  localparam integer TableHighDw = TableDw - 1;

  integer bit_index;
  integer vector_index;

  function automatic [31:0] byte_mask(input reg [3:0] be);
    byte_mask = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  // ------------------------------------------------------------------
  // Write decode, one lane per DW of the write

  wire [OffsetWidth-1:0] low_offset;
  wire [           31:0] low_bytes;
  wire [           31:0] high_bytes;
  wire [           31:0] low_data;
  wire [           31:0] high_data;

  assign low_offset = reg_wr_offset;
  assign low_bytes  = reg_wr_valid ? byte_mask(reg_wr_be[3:0]) : 32'd0;
  assign high_bytes = reg_wr_valid ? byte_mask(reg_wr_be[7:4]) : 32'd0;
  assign low_data   = reg_wr_data[31:0];
  assign high_data  = reg_wr_data[63:32];

  // DB_STATUS is the even DW and DB_MASK the odd DW of the first pair, so only a
  // write's low DW can clear status and either DW can write the mask
  wire [31:0] status_clear_bits;
  wire [31:0] mask_write_bytes;
  wire [31:0] mask_write_data;

  assign status_clear_bits = (low_offset == StatusDw[OffsetWidth-1:0]) ? low_data & low_bytes :
      32'd0;
  assign mask_write_bytes = ((low_offset == MaskDw[OffsetWidth-1:0]) ? low_bytes : 32'd0) |
      ((low_offset == StatusDw[OffsetWidth-1:0]) ? high_bytes : 32'd0);
  assign mask_write_data = (low_offset == StatusDw[OffsetWidth-1:0]) ? high_data : low_data;

  // The scratchpads start on an even DW and are an even number, so a two-DW write
  // that reaches them starts on a scratchpad and ends on the next one
  wire [OffsetWidth-1:0] scratch_rel;

  assign scratch_rel = low_offset - ScratchDw[OffsetWidth-1:0];
  assign scratch_wr_valid = rst_n && reg_wr_valid && (scratch_rel < Scratchpads[OffsetWidth-1:0]);
  assign scratch_wr_index = scratch_rel[ScratchIndexWidth-1:0];
  assign scratch_wr_data = reg_wr_data;
  assign scratch_wr_be = reg_wr_be;

  // MSI-X table
  // The write is decoded once into one bit per table DW. The high DW of a two-DW write is
  // the next DW, so its decode is the low one moved up by one, with the DW just below the
  // table as its only new bit. No adder sits on the offset.
  wire [OffsetWidth-1:0] table_low_rel;
  wire                   table_low_hit;
  wire [   TableDws-1:0] table_low_dw;
  wire [   TableDws-1:0] table_high_dw;

  assign table_low_rel = low_offset - TableDw[OffsetWidth-1:0];
  assign table_low_hit = table_low_rel < TableDws[OffsetWidth-1:0];

  genvar table_dw;
  generate
    for (table_dw = 0; table_dw < TableDws; table_dw = table_dw + 1) begin : g_table_dw
      assign table_low_dw[table_dw] = table_low_hit &&
          (table_low_rel[TableIndexWidth-1:0] == table_dw);
    end
  endgenerate

  assign table_high_dw = {table_low_dw[TableDws-2:0], low_offset == TableHighDw[OffsetWidth-1:0]};

  // ------------------------------------------------------------------
  // Doorbell status and mask

  reg  [Doorbells-1:0] status_reg;
  reg  [Doorbells-1:0] mask_reg;
  wire [Doorbells-1:0] ring;
  wire [Doorbells-1:0] status_next;
  wire [Doorbells-1:0] mask_next;

  // A ring and a clear of one bit in one cycle leave it set, so no ring is lost
  assign ring = (ring_valid && !oneway_blocked) ? ring_bits : {Doorbells{1'b0}};
  assign status_next = (status_reg & ~status_clear_bits[Doorbells-1:0]) | ring;
  assign mask_next = (mask_reg & ~mask_write_bytes[Doorbells-1:0]) |
      (mask_write_data[Doorbells-1:0] & mask_write_bytes[Doorbells-1:0]);


  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {Doorbells{1'b0}};
      mask_reg   <= {Doorbells{1'b1}};
    end else begin
      status_reg <= status_next;
      mask_reg   <= mask_next;
    end
  end

  // ------------------------------------------------------------------
  // MSI-X table, 16 bytes per entry

  wire [Vectors*128-1:0] table_words;
  wire [    Vectors-1:0] vector_mask;

  genvar vector;
  generate
    for (vector = 0; vector < Vectors; vector = vector + 1) begin : g_vector
      wire [ 3:0] low_field;
      wire [ 3:0] high_field;
      wire [31:0] field_bytes      [0:3];
      wire [31:0] field_data       [0:3];
      reg  [31:2] address_low_reg;
      reg  [31:0] address_high_reg;
      reg  [31:0] message_data_reg;
      reg         masked_reg;

      assign low_field  = table_low_dw[4*vector+:4];
      assign high_field = table_high_dw[4*vector+:4];

      genvar field;
      for (field = 0; field < 4; field = field + 1) begin : g_field
        assign field_bytes[field] = (low_field[field] ? low_bytes : 32'd0) |
            (high_field[field] ? high_bytes : 32'd0);
        assign field_data[field] = high_field[field] ? high_data : low_data;
      end

      // Address bits 1:0 read as zero, because the message is always DW aligned
      always @(posedge clk) begin
        if (!rst_n) begin
          address_low_reg  <= 30'd0;
          address_high_reg <= 32'd0;
          message_data_reg <= 32'd0;
          masked_reg       <= 1'b1;
        end else begin
          address_low_reg <= (address_low_reg & ~field_bytes[0][31:2]) |
              (field_data[0][31:2] & field_bytes[0][31:2]);
          address_high_reg <= (address_high_reg & ~field_bytes[1]) |
              (field_data[1] & field_bytes[1]);
          message_data_reg <= (message_data_reg & ~field_bytes[2]) |
              (field_data[2] & field_bytes[2]);
          if (field_bytes[3][0]) begin
            masked_reg <= field_data[3][0];
          end
        end
      end

      assign table_words[vector*128+:128] = {
        31'd0, masked_reg, message_data_reg, address_high_reg, address_low_reg, 2'b00
      };
      assign vector_mask[vector] = masked_reg;
    end
  endgenerate

  // ------------------------------------------------------------------
  // Owed messages and the MSI-X channel

  reg                    msix_valid_reg;
  reg  [`IPN_ADDR_W-1:0] msix_addr_reg;
  reg  [           31:0] msix_data_reg;
  reg  [    Vectors-1:0] owed_reg;
  wire                   port_enable;
  wire                   send_enable;
  wire [    Vectors-1:0] unmasked;
  wire [    Vectors-1:0] pending;

  assign port_enable = cfg_msix_en && cfg_bus_master_en && !cfg_msix_mask && !oneway_blocked;
  assign send_enable = port_enable && !msix_valid_reg;
  assign unmasked = ~vector_mask;
  assign pending = owed_reg & ~(unmasked &{Vectors{port_enable}});

  // Events
  // A ring sees the mask before this cycle's write. An unmask sees the status after
  // this cycle's ring and clear, so a ring that meets its own unmask is not lost.
  wire [Doorbells-1:0] doorbell_event;
  wire [  Vectors-1:0] vector_event;

  assign doorbell_event = (ring & ~mask_reg) | (mask_reg & ~mask_next & status_next);

  generate
    for (vector = 0; vector < Vectors; vector = vector + 1) begin : g_event
      if (vector < Doorbells) begin : g_raised
        assign vector_event[vector] = doorbell_event[vector];
      end else begin : g_none
        assign vector_event[vector] = 1'b0;
      end
    end
  endgenerate

  // Pick
  // The pick reads registers alone. An event owes its message from the next cycle, so the
  // vector mask and the entry are read then, and the port's conditions, which come late
  // from the config inputs and hold for every vector alike, only gate the take.
  wire [    Vectors-1:0] candidates;
  reg  [    Vectors-1:0] candidates_below;
  wire [    Vectors-1:0] pick;
  reg  [`IPN_ADDR_W-1:0] pick_addr;
  reg  [           31:0] pick_data;
  wire                   take;
  wire [    Vectors-1:0] owed_next;

  assign candidates = owed_reg & unmasked;

  // lowest candidate, through a prefix OR rather than a carry chain
  always @* begin
    candidates_below = candidates << 1;
    for (bit_index = 1; bit_index < Vectors; bit_index = bit_index * 2) begin
      candidates_below = candidates_below | (candidates_below << bit_index);
    end
  end

  assign pick = candidates & ~candidates_below;

  always @* begin
    pick_addr = {`IPN_ADDR_W{1'b0}};
    pick_data = 32'd0;
    for (vector_index = 0; vector_index < Vectors; vector_index = vector_index + 1) begin
      if (pick[vector_index]) begin
        pick_addr = pick_addr | table_words[vector_index*128+:64];
        pick_data = pick_data | table_words[vector_index*128+64+:32];
      end
    end
  end

  // The pick waits for an empty channel instead of watching msix_ready, so the ready
  // of the arbiter stays off this path. Messages leave at most every other cycle. An
  // event of the vector being taken merges into its message.
  assign take = send_enable && (candidates != {Vectors{1'b0}});
  assign owed_next = (owed_reg | vector_event) & ~(send_enable ? pick : {Vectors{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg       <= {Vectors{1'b0}};
      msix_valid_reg <= 1'b0;
    end else begin
      owed_reg <= owed_next;
      if (take) begin
        msix_valid_reg <= 1'b1;
      end else if (msix_ready) begin
        msix_valid_reg <= 1'b0;
      end
    end
  end

  // The fields load whenever the channel is empty, so the wide OR of take stays off
  // their enables. They matter only once valid rises with them.
  always @(posedge clk) begin
    if (!msix_valid_reg) begin
      msix_addr_reg <= pick_addr;
      msix_data_reg <= pick_data;
    end
  end

  assign msix_valid = msix_valid_reg;
  assign msix_addr  = msix_addr_reg;
  assign msix_data  = msix_data_reg;

  // ------------------------------------------------------------------
  // BAR0 read mux

  // The read takes the DW pair that holds the offset. The high half is the DW at
  // offset + 1 for an even offset, which is all a two-DW read can start at, and zero
  // for an odd one.
  wire [OffsetWidth-1:0] read_even;
  wire [OffsetWidth-1:0] read_scratch_rel;
  wire [OffsetWidth-1:0] read_table_rel;
  wire [           63:0] pba_pair;
  reg  [           63:0] read_control;
  reg  [           63:0] read_pair;
  reg  [           63:0] read_data_reg;

  assign read_even = {bar0_rd_offset[OffsetWidth-1:1], 1'b0};
  assign read_scratch_rel = read_even - ScratchDw[OffsetWidth-1:0];
  assign read_table_rel = read_even - TableDw[OffsetWidth-1:0];
  assign pba_pair = {{(64 - Vectors) {1'b0}}, pending};

  always @* begin
    read_control = 64'd0;
    if (read_even == StatusDw[OffsetWidth-1:0]) begin
      read_control[Doorbells-1:0] = status_reg;
      read_control[32+:Doorbells] = mask_reg;
    end
  end

  always @* begin
    if (read_scratch_rel < Scratchpads[OffsetWidth-1:0]) begin
      read_pair = scratch_rd_data[read_scratch_rel[ScratchIndexWidth-1:1]*64+:64];
    end else if (read_table_rel < TableDws[OffsetWidth-1:0]) begin
      read_pair = table_words[read_table_rel[TableIndexWidth-1:1]*64+:64];
    end else if (read_even == PbaDw[OffsetWidth-1:0]) begin
      read_pair = pba_pair;
    end else begin
      read_pair = read_control;
    end
  end

  always @(posedge clk) begin
    if (bar0_rd_valid) begin
      if (bar0_rd_offset[0]) begin
        read_data_reg <= {32'd0, read_pair[63:32]};
      end else begin
        read_data_reg <= read_pair;
      end
    end
  end

  assign bar0_rd_data = read_data_reg;

endmodule
