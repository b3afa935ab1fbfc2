// Cover points bound into ipn_tag_pool: tags back from quarantine, and each class at work

`include "ipn_defs.vh"

module ipn_cov_tag_pool (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  alloc_pop,
    input wire                  alloc_long,
    input wire                  fresh_left,
    input wire [`IPN_TAG_W-1:0] alloc_tag,
    input wire                  release_now,
    input wire                  release_long,
    input wire [`IPN_TAG_W-1:0] release_tag,
    input wire                  free_valid,
    input wire [`IPN_TAG_W-1:0] free_tag,
    input wire                  quarantine_valid,
    input wire [`IPN_TAG_W-1:0] quarantine_tag
);

  // Tags back from quarantine, and those of them handed out again
  logic [`IPN_TAGS-1:0] back_reg;
  logic [`IPN_TAGS-1:0] reissued_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_reg     <= '0;
      reissued_reg <= '0;
    end else begin
      if (release_now) back_reg[release_tag] <= 1'b1;
      if (alloc_pop && !fresh_left && back_reg[alloc_tag]) begin
        back_reg[alloc_tag]     <= 1'b0;
        reissued_reg[alloc_tag] <= 1'b1;
      end
      if (free_valid) reissued_reg[free_tag] <= 1'b0;
      if (quarantine_valid) reissued_reg[quarantine_tag] <= 1'b0;
    end
  end

  // A piece on a tag that had ended without its data is ended by its completion
  cpl_on_tag_back_from_quarantine: cover property (
      @(posedge clk) rst_n && free_valid && reissued_reg[free_tag]);

  // Issues from each class, and quarantine releases into each class's free FIFO
  issue_short_tag: cover property (@(posedge clk) rst_n && alloc_pop && !alloc_long);
  issue_long_tag: cover property (@(posedge clk) rst_n && alloc_pop && alloc_long);
  release_short_tag: cover property (@(posedge clk) rst_n && release_now && !release_long);
  release_long_tag: cover property (@(posedge clk) rst_n && release_now && release_long);

endmodule

bind ipn_tag_pool ipn_cov_tag_pool u_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_pop       (alloc_pop),
    .alloc_long      (show_long),
    .fresh_left      (show_long ? long_fresh_left : short_fresh_left),
    .alloc_tag       (alloc_tag),
    .release_now     (release_now),
    .release_long    (long_push),
    .release_tag     (quarantine_head_tag),
    .free_valid      (free_valid),
    .free_tag        (free_tag),
    .quarantine_valid(quarantine_valid),
    .quarantine_tag  (quarantine_tag)
);
