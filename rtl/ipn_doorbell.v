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

  // The conditions and masks are read before this cycle's writes, so an event and a
  // mask write in one cycle decide on the old mask. The port's conditions come late from
  // the config inputs and hold for every vector alike, so the pick leaves them out and
  // they only gate the take.
  assign port_enable = cfg_msix_en && cfg_bus_master_en && !cfg_msix_mask && !oneway_blocked;
  assign send_enable = port_enable && !msix_valid_reg;
  assign unmasked = ~vector_mask;
  assign pending = owed_reg & ~(unmasked &{Vectors{port_enable}});

  // Pick under each outcome of the register write
  // The decode of the write's offset is the latest input of the pick, so the pick is formed
  // for all three outcomes (no mask write, a write of DB_MASK, a write of the DB_STATUS
  // pair whose high DW writes the mask) from the write's data alone, and the decode
  // selects among the results.
  localparam integer Outcomes = 3;
  localparam integer OutcomeNone = 0;
  localparam integer OutcomeMask = 1;
  localparam integer OutcomeStatus = 2;

  wire [           Doorbells-1:0] ring_event;
  wire [  Outcomes*Doorbells-1:0] unmask_event;
  wire [    Outcomes*Vectors-1:0] outcome_owed_next;
  wire [            Outcomes-1:0] outcome_take;
  wire [Outcomes*`IPN_ADDR_W-1:0] outcome_addr;
  wire [         Outcomes*32-1:0] outcome_data;
  wire                            write_status;
  wire                            write_mask;
  wire [             Vectors-1:0] owed_next;
  wire                            take;
  wire [         `IPN_ADDR_W-1:0] pick_addr;
  wire [                    31:0] pick_data;

  // A ring sees the mask before this cycle's write. An unmask sees the status after
  // this cycle's ring and clear, so a ring that meets its own unmask is not lost.
  assign ring_event = ring & ~mask_reg;
  assign unmask_event[OutcomeNone*Doorbells+:Doorbells] = {Doorbells{1'b0}};
  assign unmask_event[OutcomeMask*Doorbells+:Doorbells] = mask_reg & low_bytes[Doorbells-1:0] &
      ~low_data[Doorbells-1:0] & (status_reg | ring);
  assign unmask_event[OutcomeStatus*Doorbells+:Doorbells] = mask_reg &
      high_bytes[Doorbells-1:0] & ~high_data[Doorbells-1:0] &
      ((status_reg & ~(low_data[Doorbells-1:0] & low_bytes[Doorbells-1:0])) | ring);

  genvar outcome;
  generate
    for (outcome = 0; outcome < Outcomes; outcome = outcome + 1) begin : g_outcome
      wire [  Doorbells-1:0] event_bits;
      wire [    Vectors-1:0] vector_event;
      wire [    Vectors-1:0] owed;
      wire [    Vectors-1:0] candidates;
      reg  [    Vectors-1:0] candidates_below;
      wire [    Vectors-1:0] pick;
      reg  [`IPN_ADDR_W-1:0] addr;
      reg  [           31:0] data;

      assign event_bits = ring_event | unmask_event[outcome*Doorbells+:Doorbells];

      for (vector = 0; vector < Vectors; vector = vector + 1) begin : g_event
        if (vector < Doorbells) begin : g_raised
          assign vector_event[vector] = event_bits[vector];
        end else begin : g_none
          assign vector_event[vector] = 1'b0;
        end
      end

      assign owed = owed_reg | vector_event;
      assign candidates = owed & unmasked;

      // lowest candidate, through a prefix OR rather than a carry chain
      always @* begin
        candidates_below = candidates << 1;
        for (bit_index = 1; bit_index < Vectors; bit_index = bit_index * 2) begin
          candidates_below = candidates_below | (candidates_below << bit_index);
        end
      end

      assign pick = candidates & ~candidates_below;

      always @* begin
        addr = {`IPN_ADDR_W{1'b0}};
        data = 32'd0;
        for (vector_index = 0; vector_index < Vectors; vector_index = vector_index + 1) begin
          if (pick[vector_index]) begin
            addr = addr | table_words[vector_index*128+:64];
            data = data | table_words[vector_index*128+64+:32];
          end
        end
      end

      // The pick waits for an empty channel instead of watching msix_ready, so the ready
      // of the arbiter stays off this path. Messages leave at most every other cycle.
      assign outcome_take[outcome] = send_enable && (candidates != {Vectors{1'b0}});
      assign outcome_owed_next[outcome*Vectors+:Vectors] = owed &
          ~(send_enable ? pick : {Vectors{1'b0}});
      assign outcome_addr[outcome*`IPN_ADDR_W+:`IPN_ADDR_W] = addr;
      assign outcome_data[outcome*32+:32] = data;
    end
  endgenerate

  assign write_status = low_offset == StatusDw[OffsetWidth-1:0];
  assign write_mask = low_offset == MaskDw[OffsetWidth-1:0];

  assign owed_next = write_status ? outcome_owed_next[OutcomeStatus*Vectors+:Vectors] :
      write_mask ? outcome_owed_next[OutcomeMask*Vectors+:Vectors] :
      outcome_owed_next[OutcomeNone*Vectors+:Vectors];
  assign take = write_status ? outcome_take[OutcomeStatus] :
      write_mask ? outcome_take[OutcomeMask] : outcome_take[OutcomeNone];
  assign pick_addr = write_status ? outcome_addr[OutcomeStatus*`IPN_ADDR_W+:`IPN_ADDR_W] :
      write_mask ? outcome_addr[OutcomeMask*`IPN_ADDR_W+:`IPN_ADDR_W] :
      outcome_addr[OutcomeNone*`IPN_ADDR_W+:`IPN_ADDR_W];
  assign pick_data = write_status ? outcome_data[OutcomeStatus*32+:32] :
      write_mask ? outcome_data[OutcomeMask*32+:32] : outcome_data[OutcomeNone*32+:32];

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
