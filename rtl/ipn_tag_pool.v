// Tag pool of one read path: 256 proxy tags, a free FIFO and a quarantine FIFO.
// Tags are first handed out from a counter, then from the free FIFO, which takes the tags
// of pieces that ended normally or with the completer's UR or CA. A tag whose piece ended
// without its data waits in the quarantine FIFO with its entry time and moves to the free
// FIFO one timeout period later.

`include "ipn_defs.vh"

module ipn_tag_pool (
    input wire clk,
    input wire rst_n,

    input wire [`IPN_US_W-1:0] time_us,
    input wire [`IPN_US_W-1:0] cpl_timeout_us,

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

  localparam integer QuarantineWidth = `IPN_TAG_W + `IPN_US_W;

  // Tags never handed out since reset
  reg  [       `IPN_TAG_W:0] fresh_reg;
  wire                       fresh_left = ~fresh_reg[`IPN_TAG_W];

  // Free FIFO
  wire                       free_push;
  wire [     `IPN_TAG_W-1:0] free_push_tag;
  wire                       free_head_valid;
  wire [     `IPN_TAG_W-1:0] free_head_tag;
  wire                       free_pop = alloc_pop & ~fresh_left;

  // Quarantine FIFO
  wire                       quarantine_head_valid;
  wire [QuarantineWidth-1:0] quarantine_head;
  wire [     `IPN_TAG_W-1:0] quarantine_head_tag = quarantine_head[`IPN_TAG_W-1:0];
  wire [      `IPN_US_W-1:0] quarantine_head_time = quarantine_head[QuarantineWidth-1:`IPN_TAG_W];
  wire [      `IPN_US_W-1:0] quarantine_age = time_us - quarantine_head_time;
  reg                        expired_reg;
  reg                        released_reg;

  // The expiry is registered, so the cycle after a release waits for the new head's compare.
  // Completions on this port take the free FIFO's write port first.
  wire                       release_now = expired_reg & ~released_reg & ~free_valid;

  assign free_push     = free_valid | release_now;
  assign free_push_tag = free_valid ? free_tag : quarantine_head_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg    <= {(`IPN_TAG_W + 1) {1'b0}};
      expired_reg  <= 1'b0;
      released_reg <= 1'b0;
    end else begin
      if (alloc_pop & fresh_left) begin
        fresh_reg <= fresh_reg + {{`IPN_TAG_W{1'b0}}, 1'b1};
      end
      expired_reg  <= quarantine_head_valid & (quarantine_age >= cpl_timeout_us);
      released_reg <= release_now;
    end
  end

  ipn_tag_fifo #(
      .DEPTH(`IPN_TAGS),
      .WIDTH(`IPN_TAG_W)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (free_push),
      .push_data (free_push_tag),
      .pop       (free_pop),
      .head_valid(free_head_valid),
      .head_data (free_head_tag),
      .count     (free_count)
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

  assign alloc_tag_valid = fresh_left | free_head_valid;
  assign alloc_tag       = fresh_left ? fresh_reg[`IPN_TAG_W-1:0] : free_head_tag;

endmodule
