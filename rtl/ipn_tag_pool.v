// Tag pool of one read path: the proxy tags in a short class (0 to 31) and a long class (32
// to 255), and one quarantine. Each class hands out tags from its own counter first and then
// from its own free FIFO, which takes the tags of pieces that ended normally or with the
// completer's UR or CA. A tag whose piece ended without its data waits in the quarantine
// FIFO with its entry time and goes back to the free FIFO of its class one timeout later.

`include "ipn_defs.vh"

module ipn_tag_pool (
    input wire clk,
    input wire rst_n,

    input wire [`IPN_US_W-1:0] time_us,
    input wire [`IPN_US_W-1:0] cpl_timeout_us,

    // Extended Tag Field Enable of the completer port, registered by the splitter
    input wire ext_tag,

    output wire                  alloc_tag_valid,
    output wire [`IPN_TAG_W-1:0] alloc_tag,
    input  wire                  alloc_pop,

    input wire                  free_valid,
    input wire [`IPN_TAG_W-1:0] free_tag,

    input wire                  quarantine_valid,
    input wire [`IPN_TAG_W-1:0] quarantine_tag,

    output wire [`IPN_TAG_W:0] free_count,
    output wire [`IPN_TAG_W:0] quarantine_count
);

  localparam integer TagW = `IPN_TAG_W;
  localparam integer ShortTags = `IPN_TAGS_SHORT;
  localparam integer ShortW = $clog2(ShortTags);
  localparam integer LongDepth = 1 << $clog2(`IPN_TAGS - ShortTags);
  localparam integer LongW = $clog2(LongDepth);
  localparam integer QuarantineWidth = TagW + `IPN_US_W;
  localparam reg [TagW:0] FirstLong = `IPN_TAGS_SHORT;

  // Tags of each class never handed out since reset
  reg [ShortW:0] short_fresh_reg;
  reg [TagW:0] long_fresh_reg;
  wire short_fresh_left = ~short_fresh_reg[ShortW];
  wire long_fresh_left = ~long_fresh_reg[TagW];
  wire [TagW-1:0] short_fresh_tag = {{(TagW - ShortW) {1'b0}}, short_fresh_reg[ShortW-1:0]};

  // Free FIFOs
  wire short_push;
  wire long_push;
  wire [TagW-1:0] push_tag;
  wire short_head_valid;
  wire long_head_valid;
  wire [TagW-1:0] short_head_tag;
  wire [TagW-1:0] long_head_tag;
  wire [ShortW:0] short_count;
  wire [LongW:0] long_count;

  // Quarantine FIFO
  wire quarantine_head_valid;
  wire [QuarantineWidth-1:0] quarantine_head;
  wire [TagW-1:0] quarantine_head_tag = quarantine_head[TagW-1:0];
  wire [`IPN_US_W-1:0] quarantine_head_time = quarantine_head[QuarantineWidth-1:TagW];
  wire [`IPN_US_W-1:0] quarantine_age = time_us - quarantine_head_time;
  reg expired_reg;
  reg released_reg;

  // The expiry is registered, so the cycle after a release waits for the new head's compare.
  // Completions on this port take the free FIFOs' write ports first.
  wire release_now = expired_reg & ~released_reg & ~free_valid;
  wire push_valid = free_valid | release_now;
  wire push_long = |push_tag[TagW-1:ShortW];

  assign push_tag   = free_valid ? free_tag : quarantine_head_tag;
  assign short_push = push_valid & ~push_long;
  assign long_push  = push_valid & push_long;

  // Class on show
  // The choice of class is kept until a pop or until its class runs dry, so the tag on
  // show does not move when the other class fills up. It falls back to the short class in
  // the cycle the enable clears.
  reg  long_chosen_reg;
  wire short_valid = short_fresh_left | short_head_valid;
  wire long_valid = long_fresh_left | long_head_valid;
  wire chosen_valid = long_chosen_reg ? long_valid : short_valid;
  wire show_long = ext_tag & long_chosen_reg;
  wire short_pop = alloc_pop & ~show_long;
  wire long_pop = alloc_pop & show_long;

  always @(posedge clk) begin
    if (!rst_n) begin
      short_fresh_reg <= {(ShortW + 1) {1'b0}};
      long_fresh_reg  <= FirstLong;
      long_chosen_reg <= 1'b0;
      expired_reg     <= 1'b0;
      released_reg    <= 1'b0;
    end else begin
      if (short_pop & short_fresh_left) begin
        short_fresh_reg <= short_fresh_reg + {{ShortW{1'b0}}, 1'b1};
      end
      if (long_pop & long_fresh_left) begin
        long_fresh_reg <= long_fresh_reg + {{TagW{1'b0}}, 1'b1};
      end
      long_chosen_reg <= ext_tag & ((alloc_pop | ~chosen_valid) ? long_valid : long_chosen_reg);
      expired_reg <= quarantine_head_valid & (quarantine_age >= cpl_timeout_us);
      released_reg <= release_now;
    end
  end

  ipn_tag_fifo #(
      .DEPTH(ShortTags),
      .WIDTH(TagW)
  ) u_short_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (short_push),
      .push_data (push_tag),
      .pop       (short_pop & ~short_fresh_left),
      .head_valid(short_head_valid),
      .head_data (short_head_tag),
      .count     (short_count)
  );

  ipn_tag_fifo #(
      .DEPTH(LongDepth),
      .WIDTH(TagW)
  ) u_long_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (long_push),
      .push_data (push_tag),
      .pop       (long_pop & ~long_fresh_left),
      .head_valid(long_head_valid),
      .head_data (long_head_tag),
      .count     (long_count)
  );

  ipn_tag_fifo #(
      .DEPTH(`IPN_TAGS),
      .WIDTH(QuarantineWidth)
  ) u_quarantine (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (quarantine_valid),
      .push_data ({time_us, quarantine_tag}),
      .pop       (release_now),
      .head_valid(quarantine_head_valid),
      .head_data (quarantine_head),
      .count     (quarantine_count)
  );

  assign alloc_tag_valid = show_long ? long_valid : short_valid;
  assign alloc_tag = show_long ? (long_fresh_left ? long_fresh_reg[TagW-1:0] : long_head_tag) :
      (short_fresh_left ? short_fresh_tag : short_head_tag);
  assign free_count = {{(TagW - ShortW) {1'b0}}, short_count} +
      {{(TagW - LongW) {1'b0}}, long_count};

endmodule
