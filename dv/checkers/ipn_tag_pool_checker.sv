// Assertions bound into ipn_tag_pool: every tag is in exactly one place, and each class
// keeps to its own tags

`include "ipn_defs.vh"

module ipn_tag_pool_checker (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  ext_tag,
    input wire                  alloc_tag_valid,
    input wire [`IPN_TAG_W-1:0] alloc_tag,
    input wire                  alloc_pop,
    input wire                  alloc_fresh,
    input wire                  free_valid,
    input wire [`IPN_TAG_W-1:0] free_tag,
    input wire                  quarantine_valid,
    input wire [`IPN_TAG_W-1:0] quarantine_tag,
    input wire                  release_now,
    input wire [`IPN_TAG_W-1:0] release_tag,
    input wire                  short_push,
    input wire                  long_push,
    input wire [`IPN_TAG_W-1:0] push_tag,
    input wire [  `IPN_TAG_W:0] short_count,
    input wire [  `IPN_TAG_W:0] long_count,
    input wire [  `IPN_TAG_W:0] quarantine_count
);

  localparam int Tags = 1 << `IPN_TAG_W;
  localparam int ShortTags = `IPN_TAGS_SHORT;

  typedef enum logic [1:0] {
    PlaceFresh,
    PlaceFree,
    PlaceQuarantine,
    PlaceHeld
  } place_t;

  int failures = 0;

  function automatic bit is_short(input logic [`IPN_TAG_W-1:0] tag);
    return int'(tag) < ShortTags;
  endfunction

  // Where each tag is, moved by the pool's own events
  place_t place[Tags];
  int short_free_tags;
  int long_free_tags;
  int quarantined_tags;
  bit long_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (place[tag]) place[tag] <= PlaceFresh;
    end else begin
      if (release_now) place[release_tag] <= PlaceFree;
      if (free_valid) place[free_tag] <= PlaceFree;
      if (quarantine_valid) place[quarantine_tag] <= PlaceQuarantine;
      if (alloc_pop) place[alloc_tag] <= PlaceHeld;
    end
  end

  always_comb begin
    short_free_tags = 0;
    long_free_tags = 0;
    quarantined_tags = 0;
    long_left = 1'b0;
    foreach (place[tag]) begin
      if (tag < `IPN_TAGS) begin
        short_free_tags += (place[tag] == PlaceFree) && (tag < ShortTags);
        long_free_tags += (place[tag] == PlaceFree) && (tag >= ShortTags);
        quarantined_tags += (place[tag] == PlaceQuarantine);
        long_left |= (tag >= ShortTags) && (place[tag] inside {PlaceFresh, PlaceFree}) &&
            !(alloc_pop && (alloc_tag == tag));
      end
    end
  end

  // A tag is handed out from the place the pool takes it from, never held or quarantined
  a_alloc_not_held:
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_pop |-> alloc_tag_valid &&
      (place[alloc_tag] == (alloc_fresh ? PlaceFresh : PlaceFree)))
  else begin
    failures++;
    $error("a_alloc_not_held");
  end

  // With the enable clear, only the short class is shown
  a_alloc_class:
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_tag_valid && !ext_tag |-> is_short(alloc_tag))
  else begin
    failures++;
    $error("a_alloc_class");
  end

  // Any tag handed out with the enable set moves the choice to the long class when one of
  // its tags is left, so the next tag handed out under the enable is a long one
  bit long_due;

  always_ff @(posedge clk) begin
    if (!rst_n || !ext_tag) begin
      long_due <= 1'b0;
    end else if (alloc_pop) begin
      long_due <= long_left;
    end
  end

  a_long_first:
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_pop && ext_tag && long_due |-> !is_short(alloc_tag))
  else begin
    failures++;
    $error("a_long_first");
  end

  // Only held tags come back, and only quarantined ones leave quarantine
  a_free_held:
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> place[free_tag] == PlaceHeld)
  else begin
    failures++;
    $error("a_free_held");
  end

  a_quarantine_held:
  assert property (@(posedge clk) disable iff (!rst_n)
      quarantine_valid |-> place[quarantine_tag] == PlaceHeld)
  else begin
    failures++;
    $error("a_quarantine_held");
  end

  a_release_quarantined:
  assert property (@(posedge clk) disable iff (!rst_n)
      release_now |-> place[release_tag] == PlaceQuarantine)
  else begin
    failures++;
    $error("a_release_quarantined");
  end

  // Every tag that comes back goes to the free FIFO of its own class
  a_push_own_class:
  assert property (@(posedge clk) disable iff (!rst_n)
      !(short_push && long_push) && (!short_push || is_short(push_tag)) &&
      (!long_push || !is_short(push_tag)))
  else begin
    failures++;
    $error("a_push_own_class");
  end

  // The FIFOs hold exactly the free and the quarantined tags of their class
  a_counts:
  assert property (@(posedge clk) disable iff (!rst_n)
      (short_count == short_free_tags) && (long_count == long_free_tags) &&
      (quarantine_count == quarantined_tags))
  else begin
    failures++;
    $error("a_counts");
  end

endmodule

bind ipn_tag_pool ipn_tag_pool_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ext_tag         (ext_tag),
    .alloc_tag_valid (alloc_tag_valid),
    .alloc_tag       (alloc_tag),
    .alloc_pop       (alloc_pop),
    .alloc_fresh     (show_long ? long_fresh_left : short_fresh_left),
    .free_valid      (free_valid),
    .free_tag        (free_tag),
    .quarantine_valid(quarantine_valid),
    .quarantine_tag  (quarantine_tag),
    .release_now     (release_now),
    .release_tag     (quarantine_head_tag),
    .short_push      (short_push),
    .long_push       (long_push),
    .push_tag        (push_tag),
    .short_count     (short_count),
    .long_count      (long_count),
    .quarantine_count(quarantine_count)
);
