// Receive credits of the sender on two copies: in one-way mode the releases, initial credits
// and non-posted room depend on nothing from the receiver's side

`include "ipn_defs.vh"

module ipn_credit_iso_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    // Sender's side, shared by both copies
    input wire                            np_release_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input wire                            read_release_valid,
    input wire                            rx_posted_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input wire                            rx_np_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits,
    input wire                            oneway_sender,
    input wire                            pacer_stop,
    input wire [      `IPN_REL_HDR_W-1:0] pacer_header_credits,
    input wire [     `IPN_REL_DATA_W-1:0] pacer_data_credits,
    input wire [                    15:0] pacer_interval,

    // Receiver's side: the queue toward the receiver retires and has room as the receiver
    // drains it, so each copy has its own once the mode is live
    input wire                        release_valid_a,
    input wire                        release_retired_a,
    input wire [  `IPN_REL_HDR_W-1:0] retired_ph_a,
    input wire [ `IPN_REL_DATA_W-1:0] retired_pd_a,
    input wire [  `IPN_REL_HDR_W-1:0] quiet_ph_a,
    input wire [ `IPN_REL_DATA_W-1:0] quiet_pd_a,
    input wire                        has_entry_a,
    input wire                        release_valid_b,
    input wire                        release_retired_b,
    input wire [  `IPN_REL_HDR_W-1:0] retired_ph_b,
    input wire [ `IPN_REL_DATA_W-1:0] retired_pd_b,
    input wire [  `IPN_REL_HDR_W-1:0] quiet_ph_b,
    input wire [ `IPN_REL_DATA_W-1:0] quiet_pd_b,
    input wire                        has_entry_b
);

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // The mode goes live once and stays, as in the two-copy proof of the bridge. Before it the
  // receiver's inputs are the same in both copies.
  reg live_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else if (oneway_sender) begin
      live_reg <= 1'b1;
    end
  end

  always @* begin
    if (live_reg) begin
      assume (oneway_sender);
    end
    if (!(rst_n && oneway_sender)) begin
      assume (release_valid_a == release_valid_b && release_retired_a == release_retired_b &&
              retired_ph_a == retired_ph_b && retired_pd_a == retired_pd_b &&
              quiet_ph_a == quiet_ph_b && quiet_pd_a == quiet_pd_b && has_entry_a == has_entry_b);
    end
  end

  wire [  `IPN_REL_HDR_W-1:0] ph_a;
  wire [ `IPN_REL_DATA_W-1:0] pd_a;
  wire [  `IPN_REL_HDR_W-1:0] nph_a;
  wire [ `IPN_REL_DATA_W-1:0] npd_a;
  wire [ `IPN_HDR_CRED_W-1:0] init_ph_a;
  wire [`IPN_DATA_CRED_W-1:0] init_pd_a;
  wire                        np_room_a;
  wire [  `IPN_REL_HDR_W-1:0] ph_b;
  wire [ `IPN_REL_DATA_W-1:0] pd_b;
  wire [  `IPN_REL_HDR_W-1:0] nph_b;
  wire [ `IPN_REL_DATA_W-1:0] npd_b;
  wire [ `IPN_HDR_CRED_W-1:0] init_ph_b;
  wire [`IPN_DATA_CRED_W-1:0] init_pd_b;
  wire                        np_room_b;

  // Sender's state equal in both copies, and everything equal before the mode
  wire sender_state_equal = (a.u_header_count.owed_reg == b.u_header_count.owed_reg) &&
      (a.u_data_count.owed_reg == b.u_data_count.owed_reg) &&
      (a.interval_count_reg == b.interval_count_reg) &&
      (a.arrival_valid_reg == b.arrival_valid_reg) &&
      (a.arrival_credits_reg == b.arrival_credits_reg) &&
      (a.u_header_count.release_reg == b.u_header_count.release_reg) &&
      (a.u_data_count.release_reg == b.u_data_count.release_reg) &&
      (a.release_nph_reg == b.release_nph_reg) && (a.release_npd_reg == b.release_npd_reg) &&
      (a.np_headers_reg == b.np_headers_reg) && (a.np_data_reg == b.np_data_reg) &&
      (a.np_headers_full_reg == b.np_headers_full_reg) &&
      (a.np_data_over_reg == b.np_data_over_reg) && (a.np_data_free_reg == b.np_data_free_reg) &&
      (a.np_overflow_reg == b.np_overflow_reg) &&
      (a.np_overflow_credits_reg == b.np_overflow_credits_reg);
  wire receiver_state_equal = (a.u_header_count.unqueued_reg == b.u_header_count.unqueued_reg) &&
      (a.u_data_count.unqueued_reg == b.u_data_count.unqueued_reg) &&
      (a.u_header_count.exit_source_reg == b.u_header_count.exit_source_reg) &&
      (a.u_data_count.exit_source_reg == b.u_data_count.exit_source_reg) &&
      (a.arrival_queued_reg == b.arrival_queued_reg);

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (sender_state_equal);
        assert (live_reg || receiver_state_equal);
      end
      if (live_reg) begin
        a_isolated : assert ((ph_a == ph_b) && (pd_a == pd_b) && (nph_a == nph_b) &&
                             (npd_a == npd_b) && (init_ph_a == init_ph_b) &&
                             (init_pd_a == init_pd_b) && (np_room_a == np_room_b));
      end
    end
  end

  ipn_rx_credit a (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .posted_release_valid   (release_valid_a),
      .posted_release_retired (release_retired_a),
      .posted_retired_ph      (retired_ph_a),
      .posted_retired_pd      (retired_pd_a),
      .posted_quiet_ph        (quiet_ph_a),
      .posted_quiet_pd        (quiet_pd_a),
      .np_release_valid       (np_release_valid),
      .np_release_data_credits(np_release_data_credits),
      .read_release_valid     (read_release_valid),
      .rx_posted_valid        (rx_posted_valid),
      .rx_posted_data_credits (rx_posted_data_credits),
      .rx_posted_queued       (has_entry_a),
      .rx_np_valid            (rx_np_valid),
      .rx_np_data_credits     (rx_np_data_credits),
      .rx_np_room             (np_room_a),
      .oneway_sender          (oneway_sender),
      .pacer_stop             (pacer_stop),
      .pacer_header_credits   (pacer_header_credits),
      .pacer_data_credits     (pacer_data_credits),
      .pacer_interval         (pacer_interval),
      .exit_ready             (),
      .rx_release_ph          (ph_a),
      .rx_release_pd          (pd_a),
      .rx_release_nph         (nph_a),
      .rx_release_npd         (npd_a),
      .rx_init_ph             (init_ph_a),
      .rx_init_pd             (init_pd_a),
      .rx_init_nph            (),
      .rx_init_npd            (),
      .rx_init_cplh           (),
      .rx_init_cpld           ()
  );

  ipn_rx_credit b (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .posted_release_valid   (release_valid_b),
      .posted_release_retired (release_retired_b),
      .posted_retired_ph      (retired_ph_b),
      .posted_retired_pd      (retired_pd_b),
      .posted_quiet_ph        (quiet_ph_b),
      .posted_quiet_pd        (quiet_pd_b),
      .np_release_valid       (np_release_valid),
      .np_release_data_credits(np_release_data_credits),
      .read_release_valid     (read_release_valid),
      .rx_posted_valid        (rx_posted_valid),
      .rx_posted_data_credits (rx_posted_data_credits),
      .rx_posted_queued       (has_entry_b),
      .rx_np_valid            (rx_np_valid),
      .rx_np_data_credits     (rx_np_data_credits),
      .rx_np_room             (np_room_b),
      .oneway_sender          (oneway_sender),
      .pacer_stop             (pacer_stop),
      .pacer_header_credits   (pacer_header_credits),
      .pacer_data_credits     (pacer_data_credits),
      .pacer_interval         (pacer_interval),
      .exit_ready             (),
      .rx_release_ph          (ph_b),
      .rx_release_pd          (pd_b),
      .rx_release_nph         (nph_b),
      .rx_release_npd         (npd_b),
      .rx_init_ph             (init_ph_b),
      .rx_init_pd             (init_pd_b),
      .rx_init_nph            (),
      .rx_init_npd            (),
      .rx_init_cplh           (),
      .rx_init_cpld           ()
  );

endmodule
