// Secure-range check of the translator.
// Each 52-bit bound is compared with the translated page as two 26-bit halves, and the
// halves are registered and combined in the next cycle, to keep the carry chains short.

`include "ipn_defs.vh"

module ipn_xlate_ranges (
    input wire clk,

    // translated page and the bank its record sampled
    input wire                                        decode_epoch,
    input wire [                     `IPN_PAGE_W-1:0] decode_page,
    input wire [            2*`IPN_SECURE_RANGES-1:0] secure_range_enable,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit,

    // one cycle later
    output wire [`IPN_SECURE_RANGES-1:0] check_in_range
);

  localparam integer Ranges = `IPN_SECURE_RANGES;
  localparam integer PageHalfWidth = `IPN_PAGE_W / 2;

  wire [PageHalfWidth-1:0] decode_page_high;
  wire [PageHalfWidth-1:0] decode_page_low;

  assign decode_page_high = decode_page[`IPN_PAGE_W-1:PageHalfWidth];
  assign decode_page_low  = decode_page[PageHalfWidth-1:0];

  // Half compares
  // The ranges are read two cycles after entry from the bank the record sampled. That is
  // safe because a commit rewrites a bank only long after it stopped being live.
  wire [Ranges-1:0] range_enable;
  wire [Ranges-1:0] range_above_base_high;
  wire [Ranges-1:0] range_equal_base_high;
  wire [Ranges-1:0] range_above_base_low;
  wire [Ranges-1:0] range_below_limit_high;
  wire [Ranges-1:0] range_equal_limit_high;
  wire [Ranges-1:0] range_below_limit_low;

  genvar range;
  generate
    for (range = 0; range < Ranges; range = range + 1) begin : g_range
      wire [`IPN_PAGE_W-1:0] base;
      wire [`IPN_PAGE_W-1:0] limit;

      assign base = decode_epoch ? secure_range_base[(Ranges+range)*`IPN_PAGE_W+:`IPN_PAGE_W] :
          secure_range_base[range*`IPN_PAGE_W+:`IPN_PAGE_W];
      assign limit = decode_epoch ? secure_range_limit[(Ranges+range)*`IPN_PAGE_W+:`IPN_PAGE_W] :
          secure_range_limit[range*`IPN_PAGE_W+:`IPN_PAGE_W];
      assign range_enable[range] = decode_epoch ? secure_range_enable[Ranges+range] :
          secure_range_enable[range];

      assign range_above_base_high[range] = decode_page_high > base[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_equal_base_high[range] = decode_page_high == base[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_above_base_low[range] = decode_page_low >= base[PageHalfWidth-1:0];
      assign range_below_limit_high[range] = decode_page_high < limit[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_equal_limit_high[range] = decode_page_high == limit[`IPN_PAGE_W-1:PageHalfWidth];
      assign range_below_limit_low[range] = decode_page_low <= limit[PageHalfWidth-1:0];
    end
  endgenerate

  reg [Ranges-1:0] check_range_enable_reg;
  reg [Ranges-1:0] check_above_base_high_reg;
  reg [Ranges-1:0] check_equal_base_high_reg;
  reg [Ranges-1:0] check_above_base_low_reg;
  reg [Ranges-1:0] check_below_limit_high_reg;
  reg [Ranges-1:0] check_equal_limit_high_reg;
  reg [Ranges-1:0] check_below_limit_low_reg;

  always @(posedge clk) begin
    check_range_enable_reg     <= range_enable;
    check_above_base_high_reg  <= range_above_base_high;
    check_equal_base_high_reg  <= range_equal_base_high;
    check_above_base_low_reg   <= range_above_base_low;
    check_below_limit_high_reg <= range_below_limit_high;
    check_equal_limit_high_reg <= range_equal_limit_high;
    check_below_limit_low_reg  <= range_below_limit_low;
  end

  // Halves combined
  assign check_in_range = check_range_enable_reg &
      (check_above_base_high_reg | (check_equal_base_high_reg & check_above_base_low_reg)) &
      (check_below_limit_high_reg | (check_equal_limit_high_reg & check_below_limit_low_reg));

endmodule
