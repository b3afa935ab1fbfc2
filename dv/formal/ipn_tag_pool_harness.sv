// Tag pool proof: every tag is in exactly one place

`include "ipn_defs.vh"

module ipn_tag_pool_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`IPN_US_W-1:0] time_us,
    input wire [`IPN_US_W-1:0] cpl_timeout_us,
    input wire                  alloc_pop,
    input wire                  free_valid,
    input wire [`IPN_TAG_W-1:0] free_tag,
    input wire                  quarantine_valid,
    input wire [`IPN_TAG_W-1:0] quarantine_tag
);

  localparam integer Tags = `IPN_TAGS;
  localparam integer TagW = `IPN_TAG_W;
  localparam integer Depth = `IPN_TAGS;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire alloc_tag_valid;
  wire [TagW-1:0] alloc_tag;
  wire [TagW:0] free_count;
  wire [TagW:0] quarantine_count;

  // Tags held by live pieces. The tracker takes a tag only when one is offered, and gives
  // back only tags it holds, each to one place.
  reg [Tags-1:0] held_reg;

  always @* begin
    if (alloc_pop) begin
      assume (alloc_tag_valid);
    end
    if (free_valid) begin
      assume (held_reg[free_tag]);
    end
    if (quarantine_valid) begin
      assume (held_reg[quarantine_tag]);
    end
    if (free_valid && quarantine_valid) begin
      assume (free_tag != quarantine_tag);
    end
  end

  // Tags out with the tracker, counted apart from which they are
  reg [TagW:0] held_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_count_reg <= 0;
    end else begin
      held_count_reg <= held_count_reg + {{TagW{1'b0}}, alloc_pop} -
          {{TagW{1'b0}}, free_valid} - {{TagW{1'b0}}, quarantine_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 0;
    end else begin
      if (free_valid) begin
        held_reg[free_tag] <= 1'b0;
      end
      if (quarantine_valid) begin
        held_reg[quarantine_tag] <= 1'b0;
      end
      if (alloc_pop) begin
        held_reg[alloc_tag] <= 1'b1;
      end
    end
  end

  // Where each tag is: fresh, in the free FIFO, in quarantine or held
  wire [TagW:0] fresh = dut.fresh_reg;
  wire [TagW-1:0] free_rd = dut.u_free.rd_ptr_reg;
  wire [TagW:0] free_fill = dut.u_free.count_reg;
  wire [TagW-1:0] quarantine_rd = dut.u_quarantine.rd_ptr_reg;
  wire [TagW:0] quarantine_fill = dut.u_quarantine.count_reg;

  reg  [Tags-1:0] one_place;
  wire [Tags-1:0] quarantined;

  genvar tag;
  genvar slot;
  generate
    for (tag = 0; tag < Tags; tag = tag + 1) begin : g_tag
      wire [Depth-1:0] free_hits;
      wire [Depth-1:0] quarantine_hits;
      wire is_fresh = (fresh[TagW] == 1'b0) && (fresh[TagW-1:0] <= tag);
      for (slot = 0; slot < Depth; slot = slot + 1) begin : g_slot
        wire [TagW-1:0] free_offset = slot - free_rd;
        wire [TagW-1:0] quarantine_offset = slot - quarantine_rd;
        assign free_hits[slot] = ({1'b0, free_offset} < free_fill) &&
            (dut.u_free.u_ram.g_flops.storage[slot] == tag);
        assign quarantine_hits[slot] = ({1'b0, quarantine_offset} < quarantine_fill) &&
            (dut.u_quarantine.u_ram.g_flops.storage[slot][TagW-1:0] == tag);
      end
      assign quarantined[tag] = (quarantine_hits != 0);
      always @* begin
        one_place[tag] = ($countones({held_reg[tag], is_fresh, free_hits, quarantine_hits}) == 1);
      end
    end
  endgenerate

  // Each FIFO shows the entry at its read pointer as the head
  wire free_head_ok = (free_fill == 0) ||
      (dut.u_free.head_now == dut.u_free.u_ram.g_flops.storage[free_rd]);
  wire quarantine_head_ok = (quarantine_fill == 0) ||
      (dut.u_quarantine.head_now == dut.u_quarantine.u_ram.g_flops.storage[quarantine_rd]);

  // Pointers, counts and the pending release agree
  wire pointers_ok = (free_fill <= Depth) && (quarantine_fill <= Depth) &&
      (dut.u_free.wr_ptr_reg == free_rd + free_fill[TagW-1:0]) &&
      (dut.u_quarantine.wr_ptr_reg == quarantine_rd + quarantine_fill[TagW-1:0]) &&
      (fresh <= Tags) &&
      (held_count_reg <= Tags) &&
      ({1'b0, free_fill} + {1'b0, quarantine_fill} + {1'b0, held_count_reg} == {1'b0, fresh}) &&
      (!dut.expired_reg || dut.released_reg || (quarantine_fill != 0));

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (pointers_ok);
        assert (free_head_ok && quarantine_head_ok);
      end
      a_one_place : assert (&one_place);
      if (alloc_pop) begin
        a_alloc_not_held : assert (!held_reg[alloc_tag]);
        a_alloc_not_quarantined : assert (!quarantined[alloc_tag]);
      end
    end
  end

  ipn_tag_pool dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_us         (time_us),
      .cpl_timeout_us  (cpl_timeout_us),
      .alloc_tag_valid (alloc_tag_valid),
      .alloc_tag       (alloc_tag),
      .alloc_pop       (alloc_pop),
      .free_valid      (free_valid),
      .free_tag        (free_tag),
      .quarantine_valid(quarantine_valid),
      .quarantine_tag  (quarantine_tag),
      .free_count      (free_count),
      .quarantine_count(quarantine_count)
  );

endmodule
