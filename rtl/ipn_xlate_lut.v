// Lookup-table window of the translator.
// On entry we compare the address with BAR4 and read the segment table with the seven
// address bits below the window size. In the next cycle the segment's target replaces
// the address bits above the segment size. The translator merges the result into its
// own record.

`include "ipn_defs.vh"

module ipn_xlate_lut #(
    parameter integer LUT_WINDOW_EN = 1
) (
    input wire clk,

    // request at entry
    input wire                         req_valid,
    input wire [      `IPN_ADDR_W-1:0] req_addr,
    input wire                         req_bar4_hit,
    input wire                         live_epoch,
    input wire [                  1:0] lwin_enable,
    input wire [                  1:0] lwin_allow_posted,
    input wire [                  1:0] lwin_allow_np,
    input wire [2*`IPN_WIN_SIZE_W-1:0] lwin_size,
    input wire [      `IPN_ADDR_W-1:0] cfg_bar4_base,

    // segment table, read in the cycle after the request
    output wire                         seg_lookup_en,
    output wire [  `IPN_SEG_ADDR_W-1:0] seg_lookup_addr,
    input  wire                         seg_lookup_valid,
    input  wire [`IPN_SEG_TARGET_W-1:0] seg_lookup_target,

    // result, one cycle after entry
    output wire                   look_hit,
    output wire                   look_window_hit,
    output wire                   look_allow_posted,
    output wire                   look_allow_np,
    output wire [`IPN_ADDR_W-1:0] look_translated
);

  localparam integer SizeMin = {{(32 - `IPN_WIN_SIZE_W) {1'b0}}, `IPN_WIN_SIZE_MIN};
  localparam integer SizeMax = {{(32 - `IPN_WIN_SIZE_W) {1'b0}}, `IPN_WIN_SIZE_MAX};

  integer                       bit_index;

  // ------------------------------------------------------------------
  // Entry: window hit and segment index

  wire                          entry_lut_enable;
  wire    [`IPN_WIN_SIZE_W-1:0] entry_lut_size;
  wire                          entry_lut_allow_posted;
  wire                          entry_lut_allow_np;
  reg     [    `IPN_ADDR_W-1:0] entry_lut_mask;
  reg     [ `IPN_SEGMENT_W-1:0] entry_segment;
  wire                          entry_lut_size_ok;
  wire                          entry_lut_hit;

  assign entry_lut_enable = live_epoch ? lwin_enable[1] : lwin_enable[0];
  assign entry_lut_size = live_epoch ? lwin_size[2*`IPN_WIN_SIZE_W-1:`IPN_WIN_SIZE_W] :
      lwin_size[`IPN_WIN_SIZE_W-1:0];
  assign entry_lut_allow_posted = live_epoch ? lwin_allow_posted[1] : lwin_allow_posted[0];
  assign entry_lut_allow_np = live_epoch ? lwin_allow_np[1] : lwin_allow_np[0];

  always @* begin
    for (bit_index = 0; bit_index < `IPN_ADDR_W; bit_index = bit_index + 1) begin
      entry_lut_mask[bit_index] = (bit_index >= entry_lut_size);
    end
  end

  // The segment index is the seven address bits below the window size
  always @* begin
    entry_segment = {`IPN_SEGMENT_W{1'b0}};
    for (bit_index = SizeMin; bit_index <= SizeMax; bit_index = bit_index + 1) begin
      if (entry_lut_size == bit_index[`IPN_WIN_SIZE_W-1:0]) begin
        entry_segment = req_addr[bit_index-1-:`IPN_SEGMENT_W];
      end
    end
  end

  assign entry_lut_size_ok = (entry_lut_size >= `IPN_WIN_SIZE_MIN) &&
      (entry_lut_size <= `IPN_WIN_SIZE_MAX);
  assign entry_lut_hit = (LUT_WINDOW_EN != 0) && req_bar4_hit &&
      entry_lut_enable && entry_lut_size_ok && ~|((req_addr ^ cfg_bar4_base) & entry_lut_mask);

  assign seg_lookup_en = req_valid;
  assign seg_lookup_addr = {live_epoch, entry_segment};

  reg                       look_lut_hit_reg;
  reg                       look_lut_allow_posted_reg;
  reg                       look_lut_allow_np_reg;
  reg [`IPN_WIN_SIZE_W-1:0] look_lut_size_reg;
  reg [    `IPN_ADDR_W-1:0] look_addr_reg;

  always @(posedge clk) begin
    look_lut_hit_reg          <= entry_lut_hit;
    look_lut_allow_posted_reg <= entry_lut_allow_posted;
    look_lut_allow_np_reg     <= entry_lut_allow_np;
    look_lut_size_reg         <= entry_lut_size;
    look_addr_reg             <= req_addr;
  end

  // ------------------------------------------------------------------
  // Segment translation

  // An invalid segment counts as outside the window. No request can cross a segment,
  // because segments are at least 8 KB and aligned and no request crosses 4 KB.
  reg  [`IPN_ADDR_W-1:0] look_segment_mask;
  wire [`IPN_ADDR_W-1:0] look_segment_target;

  always @* begin
    for (bit_index = 0; bit_index < `IPN_ADDR_W; bit_index = bit_index + 1) begin
      look_segment_mask[bit_index] = (bit_index + `IPN_SEGMENT_W < look_lut_size_reg);
    end
  end

  assign look_segment_target = {seg_lookup_target, {`IPN_SEG_TARGET_LSB{1'b0}}};

  assign look_hit = look_lut_hit_reg;
  assign look_window_hit = look_lut_hit_reg && seg_lookup_valid;
  assign look_allow_posted = look_lut_allow_posted_reg;
  assign look_allow_np = look_lut_allow_np_reg;
  assign look_translated = (look_segment_target & ~look_segment_mask) |
      (look_addr_reg & look_segment_mask);

endmodule
