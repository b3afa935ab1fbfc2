// Assertions bound into ipn_tag_pool: every tag is in exactly one place

`include "ipn_defs.vh"

module ipn_tag_pool_checker (
    input wire                  clk,
    input wire                  rst_n,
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
    input wire [  `IPN_TAG_W:0] free_count,
    input wire [  `IPN_TAG_W:0] quarantine_count
);

  localparam int Tags = 1 << `IPN_TAG_W;

  typedef enum logic [1:0] {
    PlaceFresh,
    PlaceFree,
    PlaceQuarantine,
    PlaceHeld
  } place_t;

  int failures = 0;

  // Where each tag is, moved by the pool's own events
  place_t place[Tags];
  int free_tags;
  int quarantined_tags;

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
    free_tags = 0;
    quarantined_tags = 0;
    foreach (place[tag]) begin
      free_tags += (place[tag] == PlaceFree);
      quarantined_tags += (place[tag] == PlaceQuarantine);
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

  // The FIFOs hold exactly the free and the quarantined tags
  a_counts:
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_count == free_tags) && (quarantine_count == quarantined_tags))
  else begin
    failures++;
    $error("a_counts");
  end

endmodule

bind ipn_tag_pool ipn_tag_pool_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_tag_valid (alloc_tag_valid),
    .alloc_tag       (alloc_tag),
    .alloc_pop       (alloc_pop),
    .alloc_fresh     (fresh_left),
    .free_valid      (free_valid),
    .free_tag        (free_tag),
    .quarantine_valid(quarantine_valid),
    .quarantine_tag  (quarantine_tag),
    .release_now     (release_now),
    .release_tag     (quarantine_head_tag),
    .free_count      (free_count),
    .quarantine_count(quarantine_count)
);
