// Receive-credit releases and initial credits of one port.
// Posted credits normally go back as the posted queue retires the port's records, and a
// receiver overflow goes back through the queue as well, behind the records before it.
// While the port is the sender of live one-way mode, a pacer releases them instead from a
// count of the credits the partner is owed, and the queue's releases are absorbed into that
// count. When the mode ends we return everything owed except what the queue still holds.
// Each class keeps its posted counts in an ipn_rx_credit_count of its own. Non-posted
// credits are counted as received less released, and a request that finds them spent is a
// receiver overflow whose credits we release at once.

`include "ipn_defs.vh"

module ipn_rx_credit (
    input wire clk,
    input wire rst_n,

    input  wire                            posted_release_valid,
    input  wire                            posted_release_retired,
    input  wire [      `IPN_REL_HDR_W-1:0] posted_retired_ph,
    input  wire [     `IPN_REL_DATA_W-1:0] posted_retired_pd,
    input  wire [      `IPN_REL_HDR_W-1:0] posted_quiet_ph,
    input  wire [     `IPN_REL_DATA_W-1:0] posted_quiet_pd,
    input  wire                            np_release_valid,
    input  wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input  wire                            read_release_valid,
    input  wire                            rx_posted_valid,
    input  wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input  wire                            rx_posted_queued,
    input  wire                            rx_np_valid,
    input  wire [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits,
    output wire                            rx_np_room,

    // one-way pacer
    input  wire                       oneway_sender,
    input  wire                       pacer_stop,
    input  wire [ `IPN_REL_HDR_W-1:0] pacer_header_credits,
    input  wire [`IPN_REL_DATA_W-1:0] pacer_data_credits,
    input  wire [               15:0] pacer_interval,
    output wire                       exit_ready,

    output wire [  `IPN_REL_HDR_W-1:0] rx_release_ph,
    output wire [ `IPN_REL_DATA_W-1:0] rx_release_pd,
    output wire [  `IPN_REL_HDR_W-1:0] rx_release_nph,
    output wire [ `IPN_REL_DATA_W-1:0] rx_release_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_ph,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_pd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_nph,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_cplh,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_cpld
);

  localparam integer HdrW = `IPN_HDR_CRED_W;
  localparam integer DataW = `IPN_DATA_CRED_W;
  localparam integer RelHdrW = `IPN_REL_HDR_W;
  localparam integer RelDataW = `IPN_REL_DATA_W;
  localparam integer TlpDataW = `IPN_TLP_DATA_CRED_W;
  localparam integer IntervalW = 16;

  localparam reg [IntervalW-1:0] IntervalOne = 1;

  // Posted arrivals, registered because the parser's decode and the queue's room decision
  // both come late in their cycle
  reg                arrival_valid_reg;
  reg                arrival_queued_reg;
  reg [TlpDataW-1:0] arrival_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_reg <= 1'b0;
    end else begin
      arrival_valid_reg <= rx_posted_valid;
    end
  end

  always @(posedge clk) begin
    arrival_queued_reg  <= rx_posted_queued;
    arrival_credits_reg <= rx_posted_data_credits;
  end

  // Posted inputs of this cycle
  // Missed credits are those of a one-way sender's TLP without room, which the queue never
  // holds. The queue's release comes with both of its values, and the counts take the
  // retired flag only after their adders.
  wire             missed;
  wire [ HdrW-1:0] received_headers;
  wire [DataW-1:0] received_data;
  wire [ HdrW-1:0] missed_headers;
  wire [DataW-1:0] missed_data;
  wire [ HdrW-1:0] retired_headers;
  wire [DataW-1:0] retired_data;
  wire [ HdrW-1:0] quiet_headers;
  wire [DataW-1:0] quiet_data;

  assign missed = arrival_valid_reg & ~arrival_queued_reg;
  assign received_headers = {{(HdrW - 1) {1'b0}}, arrival_valid_reg};
  assign received_data = arrival_valid_reg ?
      {{(DataW - TlpDataW) {1'b0}}, arrival_credits_reg} : {DataW{1'b0}};
  assign missed_headers = {{(HdrW - 1) {1'b0}}, missed};
  assign missed_data = missed ? {{(DataW - TlpDataW) {1'b0}}, arrival_credits_reg} : {DataW{1'b0}};
  assign retired_headers = posted_release_valid ?
      {{(HdrW - RelHdrW) {1'b0}}, posted_retired_ph} : {HdrW{1'b0}};
  assign retired_data = posted_release_valid ?
      {{(DataW - RelDataW) {1'b0}}, posted_retired_pd} : {DataW{1'b0}};
  assign quiet_headers = posted_release_valid ?
      {{(HdrW - RelHdrW) {1'b0}}, posted_quiet_ph} : {HdrW{1'b0}};
  assign quiet_data = posted_release_valid ?
      {{(DataW - RelDataW) {1'b0}}, posted_quiet_pd} : {DataW{1'b0}};

  // Pacer interval
  // The count rests at 1 while the pacer does not run, so a start or a resume waits a whole
  // interval, and an interval of 0 fires every cycle as 1 does. The counts take the fire
  // without oneway_sender, which they apply last.
  reg  [IntervalW-1:0] interval_count_reg;
  wire                 pacer_run;
  wire                 pacer_due;
  wire                 pacer_fire;

  assign pacer_run  = oneway_sender & ~pacer_stop;
  assign pacer_due  = ~pacer_stop & (interval_count_reg >= pacer_interval);
  assign pacer_fire = oneway_sender & pacer_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_count_reg <= IntervalOne;
    end else if (!pacer_run || pacer_fire) begin
      interval_count_reg <= IntervalOne;
    end else begin
      interval_count_reg <= interval_count_reg + IntervalOne;
    end
  end

  // Posted counts, one per class
  // Only the checker reads the owed counts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HdrW-1:0] owed_headers;
  wire [DataW-1:0] owed_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire exit_blocked_headers;
  wire exit_blocked_data;
  wire [RelHdrW-1:0] posted_ph;
  wire [RelDataW-1:0] posted_pd;

  ipn_rx_credit_count #(
      .WIDTH        (HdrW),
      .RELEASE_WIDTH(RelHdrW)
  ) u_header_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .oneway_sender  (oneway_sender),
      .pacer_due      (pacer_due),
      .pacer_credits  (pacer_header_credits),
      .received       (received_headers),
      .missed         (missed_headers),
      .retired        (posted_release_retired),
      .queue_retired  (retired_headers),
      .queue_quiet    (quiet_headers),
      .owed           (owed_headers),
      .exit_blocked   (exit_blocked_headers),
      .release_credits(posted_ph)
  );

  ipn_rx_credit_count #(
      .WIDTH        (DataW),
      .RELEASE_WIDTH(RelDataW)
  ) u_data_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .oneway_sender  (oneway_sender),
      .pacer_due      (pacer_due),
      .pacer_credits  (pacer_data_credits),
      .received       (received_data),
      .missed         (missed_data),
      .retired        (posted_release_retired),
      .queue_retired  (retired_data),
      .queue_quiet    (quiet_data),
      .owed           (owed_data),
      .exit_blocked   (exit_blocked_data),
      .release_credits(posted_pd)
  );

  // Leaving the mode waits until the queue's free space covers every credit the partner holds
  assign exit_ready = ~oneway_sender | ~(exit_blocked_headers | exit_blocked_data);

  // Non-posted credits held
  // Every start beat of the class counts, overflows included, and the releases count in the
  // cycle the partner sees them. The flags are registered so that the parser's start beat
  // meets only a compare.
  reg  [ RelHdrW-1:0] release_nph_reg;
  reg  [RelDataW-1:0] release_npd_reg;
  reg  [    HdrW-1:0] np_headers_reg;
  reg  [   DataW-1:0] np_data_reg;
  reg                 np_headers_full_reg;
  reg                 np_data_over_reg;
  reg  [   DataW-1:0] np_data_free_reg;
  wire [    HdrW-1:0] np_headers_next;
  wire [   DataW-1:0] np_data_next;

  assign np_headers_next = np_headers_reg + {{(HdrW - 1) {1'b0}}, rx_np_valid} -
      {{(HdrW - RelHdrW) {1'b0}}, release_nph_reg};
  assign np_data_next = np_data_reg +
      (rx_np_valid ? {{(DataW - TlpDataW) {1'b0}}, rx_np_data_credits} : {DataW{1'b0}}) -
      {{(DataW - RelDataW) {1'b0}}, release_npd_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      np_headers_reg      <= {HdrW{1'b0}};
      np_data_reg         <= {DataW{1'b0}};
      np_headers_full_reg <= 1'b0;
      np_data_over_reg    <= 1'b0;
      np_data_free_reg    <= `IPN_INIT_NPD;
    end else begin
      np_headers_reg <= np_headers_next;
      np_data_reg <= np_data_next;
      np_headers_full_reg <= (np_headers_next >= `IPN_INIT_NPH);
      np_data_over_reg <= (np_data_next > `IPN_INIT_NPD);
      np_data_free_reg    <= (np_data_next >= `IPN_INIT_NPD) ? {DataW{1'b0}} :
          `IPN_INIT_NPD - np_data_next;
    end
  end

  assign rx_np_room = !np_headers_full_reg && !np_data_over_reg &&
      ({{(DataW - TlpDataW) {1'b0}}, rx_np_data_credits} <= np_data_free_reg);

  // Overflows
  reg                np_overflow_reg;
  reg [TlpDataW-1:0] np_overflow_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      np_overflow_reg <= 1'b0;
    end else begin
      np_overflow_reg <= rx_np_valid && !rx_np_room;
    end
  end

  always @(posedge clk) begin
    np_overflow_credits_reg <= rx_np_data_credits;
  end

  // Non-posted release path
  // A forwarded read releases its header from the read path, a local completion from the
  // local completer and an overflow from here, all possibly in one cycle. Reads carry no
  // data.
  wire [ RelHdrW-1:0] np_ph_next;
  wire [RelDataW-1:0] np_pd_next;

  assign np_ph_next = {{(RelHdrW - 1) {1'b0}}, np_release_valid} +
      {{(RelHdrW - 1) {1'b0}}, read_release_valid} + {{(RelHdrW - 1) {1'b0}}, np_overflow_reg};
  assign np_pd_next = (np_release_valid ?
      {{(RelDataW - TlpDataW) {1'b0}}, np_release_data_credits} : {RelDataW{1'b0}}) +
      (np_overflow_reg ? {{(RelDataW - TlpDataW) {1'b0}}, np_overflow_credits_reg} :
      {RelDataW{1'b0}});

  // Release registers
  always @(posedge clk) begin
    if (!rst_n) begin
      release_nph_reg <= {RelHdrW{1'b0}};
      release_npd_reg <= {RelDataW{1'b0}};
    end else begin
      release_nph_reg <= np_ph_next;
      release_npd_reg <= np_pd_next;
    end
  end

  assign rx_release_ph  = posted_ph;
  assign rx_release_pd  = posted_pd;
  assign rx_release_nph = release_nph_reg;
  assign rx_release_npd = release_npd_reg;

  // Advertised credits
  assign rx_init_ph     = `IPN_INIT_PH;
  assign rx_init_pd     = `IPN_INIT_PD;
  assign rx_init_nph    = `IPN_INIT_NPH;
  assign rx_init_npd    = `IPN_INIT_NPD;
  assign rx_init_cplh   = `IPN_INIT_CPLH;
  assign rx_init_cpld   = `IPN_INIT_CPLD;

endmodule
