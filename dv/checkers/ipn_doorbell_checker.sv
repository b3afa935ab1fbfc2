// Assertions for ipn_doorbell

`include "ipn_defs.vh"

module ipn_doorbell_checker (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ring_valid,
    input logic [   `IPN_DOORBELLS-1:0] ring_bits,
    input logic                         cfg_msix_en,
    input logic                         cfg_msix_mask,
    input logic                         cfg_bus_master_en,
    input logic                         oneway_blocked,
    input logic                         msix_valid,
    input logic                         msix_ready,
    input logic [      `IPN_ADDR_W-1:0] msix_addr,
    input logic [                 31:0] msix_data,
    input logic [   `IPN_DOORBELLS-1:0] status_reg,
    input logic [   `IPN_DOORBELLS-1:0] mask_reg,
    input logic [`IPN_MSIX_VECTORS-1:0] vector_mask,
    input logic [`IPN_MSIX_VECTORS-1:0] owed_reg,
    input logic [`IPN_MSIX_VECTORS-1:0] candidates,
    input logic [`IPN_MSIX_VECTORS-1:0] pick,
    input logic                         take,
    input logic [`IPN_MSIX_VECTORS-1:0] pending
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  localparam integer Vectors = `IPN_MSIX_VECTORS;
  localparam integer Doorbells = `IPN_DOORBELLS;

  logic allowed;

  assign allowed = cfg_msix_en && cfg_bus_master_en && !cfg_msix_mask && !oneway_blocked;

  // MSI-X handshake
  a_msix_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && msix_valid && !msix_ready |=> msix_valid && $stable(
      {msix_addr, msix_data}
  ));

  a_msix_dw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) msix_valid |-> msix_addr[1:0] == 2'b00);

  // An offer starts only from a vector that was unmasked while the port allowed it
  a_msix_offer_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
      msix_valid
  ) |-> $past(
      take && allowed && ((pick & vector_mask) == '0)
  ));

  a_no_pick_while_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !allowed |-> !take);

  // One vector at a time, the lowest that can go
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> $onehot(pick));

  a_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ((pick & candidates) == pick) && (((pick - 1'b1) & candidates) == '0));

  a_pick_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !msix_valid);

  a_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && take |=> (owed_reg & $past(pick)) == '0);

  // The PBA shows only masked or blocked vectors
  a_pending_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pending & ~vector_mask & {Vectors{allowed}}) == '0);

  a_pending_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~owed_reg) == '0);

  // Rings are never lost, and none is taken on a blocked side
  a_ring_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && ring_valid && !oneway_blocked |=> (status_reg & $past(
      ring_bits
  )) == $past(
      ring_bits
  ));

  a_blocked_ring_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && oneway_blocked |=> (status_reg & ~$past(
      status_reg
  )) == '0);

  // Port reset values
  a_reset_values :
  assert property (@(posedge clk)
      !rst_n |=> !msix_valid && (status_reg == '0) && (mask_reg == {Doorbells{1'b1}}) &&
      (owed_reg == '0) && (vector_mask == {Vectors{1'b1}}));

endmodule

bind ipn_doorbell ipn_doorbell_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ring_valid       (ring_valid),
    .ring_bits        (ring_bits),
    .cfg_msix_en      (cfg_msix_en),
    .cfg_msix_mask    (cfg_msix_mask),
    .cfg_bus_master_en(cfg_bus_master_en),
    .oneway_blocked   (oneway_blocked),
    .msix_valid       (msix_valid),
    .msix_ready       (msix_ready),
    .msix_addr        (msix_addr),
    .msix_data        (msix_data),
    .status_reg       (status_reg),
    .mask_reg         (mask_reg),
    .vector_mask      (vector_mask),
    .owed_reg         (owed_reg),
    .candidates       (candidates),
    .pick             (pick),
    .take             (take),
    .pending          (pending)
);
