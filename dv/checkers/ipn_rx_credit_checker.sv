// Assertions bound into ipn_rx_credit

`include "ipn_defs.vh"

module ipn_rx_credit_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             posted_release_valid,
    input wire                             posted_release_retired,
    input wire [       `IPN_REL_HDR_W-1:0] posted_retired_ph,
    input wire [      `IPN_REL_DATA_W-1:0] posted_retired_pd,
    input wire [       `IPN_REL_HDR_W-1:0] posted_quiet_ph,
    input wire [      `IPN_REL_DATA_W-1:0] posted_quiet_pd,
    input wire                             np_release_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input wire                             read_release_valid,
    input wire                             rx_posted_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input wire                             rx_posted_queued,
    input wire                             rx_np_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits,
    input wire                             rx_np_room,
    input wire                             oneway_sender,
    input wire                             pacer_stop,
    input wire [       `IPN_REL_HDR_W-1:0] pacer_header_credits,
    input wire [      `IPN_REL_DATA_W-1:0] pacer_data_credits,
    input wire [                     15:0] pacer_interval,
    input wire                             exit_ready,
    input wire [      `IPN_HDR_CRED_W-1:0] owed_headers_reg,
    input wire [     `IPN_DATA_CRED_W-1:0] owed_data_reg,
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

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  localparam longint RelHdrMax = (longint'(1) << `IPN_REL_HDR_W) - 1;
  localparam longint RelDataMax = (longint'(1) << `IPN_REL_DATA_W) - 1;

  int failures = 0;

  function automatic longint smaller(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint clamped(longint value, longint most);
    return (value < 0) ? 0 : smaller(value, most);
  endfunction

  // Posted credits of this cycle
  longint received_headers;
  longint received_data;
  longint entry_headers;
  longint entry_data;
  longint queue_headers;
  longint queue_data;

  always_comb begin
    received_headers = rx_posted_valid ? 1 : 0;
    received_data = rx_posted_valid ? longint'(rx_posted_data_credits) : 0;
    entry_headers = (rx_posted_valid && rx_posted_queued) ? 1 : 0;
    entry_data = (rx_posted_valid && rx_posted_queued) ? longint'(rx_posted_data_credits) : 0;
    queue_headers = !posted_release_valid ? 0 :
        longint'(posted_release_retired ? posted_retired_ph : posted_quiet_ph);
    queue_data = !posted_release_valid ? 0 :
        longint'(posted_release_retired ? posted_retired_pd : posted_quiet_pd);
  end

  // Sums since the port left reset, up to the previous cycle
  longint received_headers_sum;
  longint received_data_sum;
  longint released_headers_sum;
  longint released_data_sum;
  longint entry_headers_sum;
  longint entry_data_sum;
  longint queue_headers_sum;
  longint queue_data_sum;

  // Owed and queued as this cycle decides. The release on the outputs now is already spent.
  longint owed_headers;
  longint owed_data;
  longint queued_headers;
  longint queued_data;

  always_comb begin
    owed_headers   = received_headers_sum - released_headers_sum - longint'(rx_release_ph);
    owed_data      = received_data_sum - released_data_sum - longint'(rx_release_pd);
    queued_headers = entry_headers_sum - queue_headers_sum;
    queued_data    = entry_data_sum - queue_data_sum;
  end

  // Pacer: an interval of 0 counts as 1, and a start or a resume waits a whole interval
  int unsigned pacer_count;
  logic        pacer_run;
  logic        pacer_fire;

  assign pacer_run  = oneway_sender && !pacer_stop;
  assign pacer_fire = pacer_run && (pacer_count >= ((pacer_interval == 0) ? 1 : pacer_interval));

  // Exit: owed less queued, then what the fields could not carry. Below zero it holds back
  // the queue's releases.
  logic   sender_before;
  logic   exit_start;
  longint exit_left_headers;
  longint exit_left_data;
  longint exit_headers;
  longint exit_data;
  logic   exit_covered;

  assign exit_start = sender_before && !oneway_sender;
  assign exit_covered = (owed_headers >= queued_headers) && (owed_data >= queued_data);

  always_comb begin
    if (!exit_start) begin
      exit_headers = exit_left_headers;
      exit_data    = exit_left_data;
    end else begin
      exit_headers = owed_headers - queued_headers;
      exit_data    = owed_data - queued_data;
    end
  end

  // Release due in the next cycle
  longint due_headers;
  longint due_data;

  always_comb begin
    if (!oneway_sender) begin
      due_headers = clamped(queue_headers + exit_headers, RelHdrMax);
      due_data    = clamped(queue_data + exit_data, RelDataMax);
    end else if (pacer_fire) begin
      due_headers = smaller(longint'(pacer_header_credits), owed_headers);
      due_data    = smaller(longint'(pacer_data_credits), owed_data);
    end else begin
      due_headers = 0;
      due_data    = 0;
    end
  end

  // What the previous cycle decided
  logic   decided;
  logic   decided_sender;
  logic   decided_fire;
  logic   decided_exit;
  longint decided_headers;
  longint decided_data;
  longint decided_owed_headers;
  longint decided_owed_data;
  longint decided_pacer_headers;
  longint decided_pacer_data;
  longint decided_lump_headers;
  longint decided_lump_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      received_headers_sum <= 0;
      received_data_sum    <= 0;
      released_headers_sum <= 0;
      released_data_sum    <= 0;
      entry_headers_sum    <= 0;
      entry_data_sum       <= 0;
      queue_headers_sum    <= 0;
      queue_data_sum       <= 0;
      pacer_count          <= 1;
      sender_before        <= 1'b0;
      exit_left_headers    <= 0;
      exit_left_data       <= 0;
      decided              <= 1'b0;
    end else begin
      received_headers_sum <= received_headers_sum + received_headers;
      received_data_sum    <= received_data_sum + received_data;
      released_headers_sum <= released_headers_sum + longint'(rx_release_ph);
      released_data_sum    <= released_data_sum + longint'(rx_release_pd);
      entry_headers_sum    <= entry_headers_sum + entry_headers;
      entry_data_sum       <= entry_data_sum + entry_data;
      queue_headers_sum    <= queue_headers_sum + queue_headers;
      queue_data_sum       <= queue_data_sum + queue_data;
      pacer_count          <= (!pacer_run || pacer_fire) ? 1 : pacer_count + 1;
      sender_before        <= oneway_sender;
      exit_left_headers    <= oneway_sender ? 0 : queue_headers + exit_headers - due_headers;
      exit_left_data       <= oneway_sender ? 0 : queue_data + exit_data - due_data;
      decided              <= 1'b1;
    end
    decided_sender        <= oneway_sender;
    decided_fire          <= pacer_fire;
    decided_exit          <= exit_start;
    decided_headers       <= due_headers;
    decided_data          <= due_data;
    decided_owed_headers  <= owed_headers;
    decided_owed_data     <= owed_data;
    decided_pacer_headers <= longint'(pacer_header_credits);
    decided_pacer_data    <= longint'(pacer_data_credits);
    decided_lump_headers  <= queue_headers + owed_headers - queued_headers;
    decided_lump_data     <= queue_data + owed_data - queued_data;
  end

  // Owed never wraps below zero, and the design's count agrees
  a_owed_not_negative:
  assert property (@(posedge clk) disable iff (!rst_n) owed_headers >= 0 && owed_data >= 0)
  else begin
    failures++;
    $error("a_owed_not_negative: owed %0d headers, %0d data", owed_headers, owed_data);
  end
  a_owed_count:
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_headers_reg == owed_headers[`IPN_HDR_CRED_W-1:0] &&
      owed_data_reg == owed_data[`IPN_DATA_CRED_W-1:0])
  else begin
    failures++;
    $error("a_owed_count: design owes %0d/%0d, checker %0d/%0d", owed_headers_reg, owed_data_reg,
           owed_headers, owed_data);
  end

  // Input contract: the queue gives back only what this port's records hold
  a_queue_holds_release:
  assert property (@(posedge clk) disable iff (!rst_n) queued_headers >= 0 && queued_data >= 0)
  else begin
    failures++;
    $error("a_queue_holds_release");
  end

  // While the sender's pacer runs or is stopped, nothing but a pacer grant is released
  a_sender_quiet_between_grants:
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && decided_sender && !decided_fire |-> rx_release_ph == 0 && rx_release_pd == 0)
  else begin
    failures++;
    $error("a_sender_quiet_between_grants: %0d/%0d released", rx_release_ph, rx_release_pd);
  end
  a_grant_bounds:
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && decided_fire |->
      rx_release_ph <= decided_pacer_headers && rx_release_ph <= decided_owed_headers &&
      rx_release_pd <= decided_pacer_data && rx_release_pd <= decided_owed_data)
  else begin
    failures++;
    $error("a_grant_bounds");
  end
  a_grant_amount:
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && decided_sender |->
      rx_release_ph == decided_headers && rx_release_pd == decided_data)
  else begin
    failures++;
    $error("a_grant_amount: %0d/%0d released, %0d/%0d due", rx_release_ph, rx_release_pd,
           decided_headers, decided_data);
  end

  // Out of the mode the queue's releases pass, and the exit returns owed less queued
  a_exit_release:
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && decided_exit |->
      rx_release_ph == clamped(decided_lump_headers, RelHdrMax) &&
      rx_release_pd == clamped(decided_lump_data, RelDataMax))
  else begin
    failures++;
    $error("a_exit_release: %0d/%0d released, %0d/%0d owed beyond the queue", rx_release_ph,
           rx_release_pd, decided_lump_headers, decided_lump_data);
  end
  a_release_out_of_mode:
  assert property (@(posedge clk) disable iff (!rst_n)
      decided && !decided_sender |->
      rx_release_ph == decided_headers && rx_release_pd == decided_data)
  else begin
    failures++;
    $error("a_release_out_of_mode: %0d/%0d released, %0d/%0d due", rx_release_ph, rx_release_pd,
           decided_headers, decided_data);
  end

  a_exit_ready:
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_ready == (!oneway_sender || exit_covered))
  else begin
    failures++;
    $error("a_exit_ready");
  end

  // Releases are quiet in reset
  a_zero_in_reset:
  assert property (@(posedge clk)
      !rst_n |=> rx_release_ph == 0 && rx_release_pd == 0 && rx_release_nph == 0 &&
      rx_release_npd == 0)
  else begin
    failures++;
    $error("a_zero_in_reset");
  end
  // Non-posted credits held: every start beat of the class less every release already out
  logic   np_overflow;
  longint np_received_headers;
  longint np_received_data;
  longint np_released_headers;
  longint np_released_data;
  longint np_held_headers;
  longint np_held_data;

  assign np_overflow = rx_np_valid && !rx_np_room;

  always_comb begin
    np_held_headers = np_received_headers - np_released_headers;
    np_held_data    = np_received_data - np_released_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      np_received_headers <= 0;
      np_received_data    <= 0;
      np_released_headers <= 0;
      np_released_data    <= 0;
    end else begin
      np_received_headers <= np_received_headers + (rx_np_valid ? 1 : 0);
      np_received_data    <= np_received_data + (rx_np_valid ? longint'(rx_np_data_credits) : 0);
      np_released_headers <= np_released_headers + longint'(rx_release_nph);
      np_released_data    <= np_released_data + longint'(rx_release_npd);
    end
  end

  a_np_held_not_negative:
  assert property (@(posedge clk) disable iff (!rst_n) np_held_headers >= 0 && np_held_data >= 0)
  else begin
    failures++;
    $error("a_np_held_not_negative: %0d headers, %0d data", np_held_headers, np_held_data);
  end
  a_np_room:
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_np_valid |-> rx_np_room == (np_held_headers < longint'(`IPN_INIT_NPH) &&
      np_held_data + longint'(rx_np_data_credits) <= longint'(`IPN_INIT_NPD)))
  else begin
    failures++;
    $error("a_np_room: room %0d with %0d headers and %0d data held, %0d needed", rx_np_room,
           np_held_headers, np_held_data, rx_np_data_credits);
  end

  // An overflow's credits go back in the cycle after the next, beside the other releases
  a_np_follows:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && rst_n |=> rx_release_nph == ($past(np_release_valid) ? 1 : 0) +
      ($past(read_release_valid) ? 1 : 0) + ($past(np_overflow, 2) ? 1 : 0) &&
      rx_release_npd == ($past(np_release_valid) ? $past(np_release_data_credits) : 0) +
      ($past(np_overflow, 2) ? $past(rx_np_data_credits, 2) : 0))
  else begin
    failures++;
    $error("a_np_follows");
  end

  // One local, one forwarded and one overflowing request per cycle at most, data not forwarded
  a_np_bounds:
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_release_nph <= 3 && rx_release_npd <= 512 && (rx_release_npd == 0 || rx_release_nph >= 1))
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
    .posted_release_retired (posted_release_retired),
    .posted_retired_ph      (posted_retired_ph),
    .posted_retired_pd      (posted_retired_pd),
    .posted_quiet_ph        (posted_quiet_ph),
    .posted_quiet_pd        (posted_quiet_pd),
    .np_release_valid       (np_release_valid),
    .np_release_data_credits(np_release_data_credits),
    .read_release_valid     (read_release_valid),
    .rx_posted_valid        (arrival_valid_reg),
    .rx_posted_data_credits (arrival_credits_reg),
    .rx_posted_queued       (arrival_queued_reg),
    .rx_np_valid            (rx_np_valid),
    .rx_np_data_credits     (rx_np_data_credits),
    .rx_np_room             (rx_np_room),
    .oneway_sender          (oneway_sender),
    .pacer_stop             (pacer_stop),
    .pacer_header_credits   (pacer_header_credits),
    .pacer_data_credits     (pacer_data_credits),
    .pacer_interval         (pacer_interval),
    .exit_ready             (exit_ready),
    .owed_headers_reg       (owed_headers),
    .owed_data_reg          (owed_data),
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
