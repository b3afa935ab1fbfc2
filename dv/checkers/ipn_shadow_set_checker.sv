// Assertions for ipn_shadow_set

`include "ipn_defs.vh"

module ipn_shadow_set_checker #(
    parameter integer SET_WIDTH = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   write_enable,
    input logic                   copy_enable,
    input logic                   live_epoch,
    input logic [  SET_WIDTH-1:0] shadow_set,
    input logic [2*SET_WIDTH-1:0] live_set
);

  // Cycles since live_epoch last changed, saturating
  logic [4:0] since_flip;
  logic       past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_flip <= 5'd31;
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      if (past_valid && (live_epoch != $past(live_epoch))) since_flip <= 5'd1;
      else if (since_flip != 5'd31) since_flip <= since_flip + 5'd1;
    end
  end

  wire [SET_WIDTH-1:0] bank0 = live_set[0+:SET_WIDTH];
  wire [SET_WIDTH-1:0] bank1 = live_set[SET_WIDTH+:SET_WIDTH];

  a_shadow_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && !write_enable |=> $stable(shadow_set));

  a_bank0_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && (bank0 != $past(bank0)) |-> $past(copy_enable) && $past(live_epoch));
  a_bank1_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && (bank1 != $past(bank1)) |-> $past(copy_enable) && !$past(live_epoch));

  // The bank that was live is written no earlier than 8 cycles after the flip.
  a_bank_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && ((bank0 != $past(bank0)) || (bank1 != $past(bank1))) |->
      $past(since_flip) >= 5'd7);

  c_back_to_back_guard :
  cover property (@(posedge clk) disable iff (!rst_n) copy_enable && since_flip == 5'd7);

endmodule

bind ipn_shadow_set ipn_shadow_set_checker #(
    .SET_WIDTH(SetWidth)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_enable(write_enable),
    .copy_enable (copy_enable),
    .live_epoch  (live_epoch),
    .shadow_set  (shadow_set_reg),
    .live_set    (live_set_reg)
);
