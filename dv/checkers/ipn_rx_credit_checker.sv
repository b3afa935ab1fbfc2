// Assertions bound into ipn_rx_credit

`include "ipn_defs.vh"

module ipn_rx_credit_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             posted_release_valid,
    input wire [       `IPN_REL_HDR_W-1:0] posted_release_ph,
    input wire [      `IPN_REL_DATA_W-1:0] posted_release_pd,
    input wire                             np_release_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input wire                             read_release_valid,
    input wire                             rx_posted_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input wire [       `IPN_REL_HDR_W-1:0] rx_release_ph,
    input wire [      `IPN_REL_DATA_W-1:0] rx_release_pd,
    input wire [       `IPN_REL_HDR_W-1:0] rx_release_nph,
    input wire [      `IPN_REL_DATA_W-1:0] rx_release_npd,
    input wire [      `IPN_HDR_CRED_W-1:0] rx_init_ph,
    input wire [     `IPN_DATA_CRED_W-1:0] rx_init_pd,
    input wire [      `IPN_HDR_CRED_W-1:0] rx_init_nph,
    input wire [     `IPN_DATA_CRED_W-1:0] rx_init_npd,
    input wire [      `IPN_HDR_CRED_W-1:0] rx_init_cplh,
    input wire [     `IPN_DATA_CRED_W-1:0] rx_init_cpld
);

  int failures = 0;

  // Posted credits taken in and given back since the port left reset
  longint posted_headers_received;
  longint posted_data_received;
  longint posted_headers_released;
  longint posted_data_released;

  always @(posedge clk) begin
    if (!rst_n) begin
      posted_headers_received <= 0;
      posted_data_received    <= 0;
      posted_headers_released <= 0;
      posted_data_released    <= 0;
    end else begin
      posted_headers_received <= posted_headers_received + (rx_posted_valid ? 1 : 0);
      posted_data_received <= posted_data_received +
          (rx_posted_valid ? longint'(rx_posted_data_credits) : 0);
      posted_headers_released <= posted_headers_released + longint'(rx_release_ph);
      posted_data_released <= posted_data_released + longint'(rx_release_pd);
    end
  end

  // Never more posted credits back than TLPs received
  a_posted_headers_bound:
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_headers_released <= posted_headers_received)
  else begin
    failures++;
    $error("a_posted_headers_bound");
  end
  a_posted_data_bound:
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_data_released <= posted_data_received)
  else begin
    failures++;
    $error("a_posted_data_bound");
  end

  // Releases are quiet in reset and follow their inputs by one cycle
  a_zero_in_reset:
  assert property (@(posedge clk)
      !rst_n |=> rx_release_ph == 0 && rx_release_pd == 0 && rx_release_nph == 0 &&
      rx_release_npd == 0)
  else begin
    failures++;
    $error("a_zero_in_reset");
  end
  a_posted_follows:
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> rx_release_ph == ($past(posted_release_valid) ? $past(posted_release_ph) : 0) &&
      rx_release_pd == ($past(posted_release_valid) ? $past(posted_release_pd) : 0))
  else begin
    failures++;
    $error("a_posted_follows");
  end
  a_np_follows:
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> rx_release_nph == ($past(np_release_valid) ? 1 : 0) +
      ($past(read_release_valid) ? 1 : 0) &&
      rx_release_npd == ($past(np_release_valid) ? $past(np_release_data_credits) : 0))
  else begin
    failures++;
    $error("a_np_follows");
  end

  // One local and one forwarded non-posted request per cycle at most, data only local
  a_np_bounds:
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_release_nph <= 2 && rx_release_npd <= 256 && (rx_release_npd == 0 || rx_release_nph >= 1))
  else begin
    failures++;
    $error("a_np_bounds");
  end

  // Advertised credits
  a_init_constants:
  assert property (@(posedge clk)
      rx_init_ph == `IPN_INIT_PH && rx_init_pd == `IPN_INIT_PD && rx_init_nph == `IPN_INIT_NPH &&
      rx_init_npd == `IPN_INIT_NPD && rx_init_cplh == `IPN_INIT_CPLH &&
      rx_init_cpld == `IPN_INIT_CPLD)
  else begin
    failures++;
    $error("a_init_constants");
  end

endmodule

bind ipn_rx_credit ipn_rx_credit_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .posted_release_valid   (posted_release_valid),
    .posted_release_ph      (posted_release_ph),
    .posted_release_pd      (posted_release_pd),
    .np_release_valid       (np_release_valid),
    .np_release_data_credits(np_release_data_credits),
    .read_release_valid     (read_release_valid),
    .rx_posted_valid        (rx_posted_valid),
    .rx_posted_data_credits (rx_posted_data_credits),
    .rx_release_ph          (rx_release_ph),
    .rx_release_pd          (rx_release_pd),
    .rx_release_nph         (rx_release_nph),
    .rx_release_npd         (rx_release_npd),
    .rx_init_ph             (rx_init_ph),
    .rx_init_pd             (rx_init_pd),
    .rx_init_nph            (rx_init_nph),
    .rx_init_npd            (rx_init_npd),
    .rx_init_cplh           (rx_init_cplh),
    .rx_init_cpld           (rx_init_cpld)
);
