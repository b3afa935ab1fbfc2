// Receive-credit releases and initial credits of one port.
// Posted credits normally go back as the posted queue retires the port's records. While the
// port is the sender of live one-way mode, a pacer releases them instead from a count of the
// credits the partner is owed, and the queue's releases are absorbed into that count. When
// the mode ends we return everything owed except what the queued records still hold.

`include "ipn_defs.vh"

module ipn_rx_credit (
    input wire clk,
    input wire rst_n,

    input wire                            posted_release_valid,
    input wire [      `IPN_REL_HDR_W-1:0] posted_release_ph,
    input wire [     `IPN_REL_DATA_W-1:0] posted_release_pd,
    input wire                            np_release_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input wire                            read_release_valid,
    input wire                            rx_posted_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input wire                            rx_posted_has_entry,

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

  // Largest release one cycle carries, widened to the counts
  localparam reg [HdrW-1:0] RelHdrMax = {{(HdrW - RelHdrW) {1'b0}}, {RelHdrW{1'b1}}};
  localparam reg [DataW-1:0] RelDataMax = {{(DataW - RelDataW) {1'b0}}, {RelDataW{1'b1}}};
  localparam reg [IntervalW-1:0] IntervalOne = 1;

  // Posted arrivals, registered because the parser's decode and the queue's room decision
  // both come late in their cycle
  reg                arrival_valid_reg;
  reg                arrival_entry_reg;
  reg [TlpDataW-1:0] arrival_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_reg <= 1'b0;
    end else begin
      arrival_valid_reg <= rx_posted_valid;
    end
  end

  always @(posedge clk) begin
    arrival_entry_reg   <= rx_posted_has_entry;
    arrival_credits_reg <= rx_posted_data_credits;
  end

  // Posted inputs of this cycle
  wire             missed;
  wire [ HdrW-1:0] received_headers;
  wire [DataW-1:0] received_data;
  wire [ HdrW-1:0] missed_headers;
  wire [DataW-1:0] missed_data;
  wire [ HdrW-1:0] queue_headers;
  wire [DataW-1:0] queue_data;
  wire [ HdrW-1:0] pacer_headers;
  wire [DataW-1:0] pacer_data;

  assign missed = arrival_valid_reg & ~arrival_entry_reg;
  assign received_headers = {{(HdrW - 1) {1'b0}}, arrival_valid_reg};
  assign received_data = arrival_valid_reg ?
      {{(DataW - TlpDataW) {1'b0}}, arrival_credits_reg} : {DataW{1'b0}};
  assign missed_headers = {{(HdrW - 1) {1'b0}}, missed};
  assign missed_data = missed ? {{(DataW - TlpDataW) {1'b0}}, arrival_credits_reg} : {DataW{1'b0}};
  assign queue_headers = posted_release_valid ?
      {{(HdrW - RelHdrW) {1'b0}}, posted_release_ph} : {HdrW{1'b0}};
  assign queue_data = posted_release_valid ?
      {{(DataW - RelDataW) {1'b0}}, posted_release_pd} : {DataW{1'b0}};
  assign pacer_headers = {{(HdrW - RelHdrW) {1'b0}}, pacer_header_credits};
  assign pacer_data = {{(DataW - RelDataW) {1'b0}}, pacer_data_credits};

  // Credit state
  // Owed counts what the partner sent and has not had back. Unqueued is owed less the
  // credits of this port's records still in the queue, which the exit returns at once.
  reg  [ HdrW-1:0] owed_headers_reg;
  reg  [DataW-1:0] owed_data_reg;
  reg  [ HdrW-1:0] unqueued_headers_reg;
  reg  [DataW-1:0] unqueued_data_reg;
  reg  [ HdrW-1:0] exit_headers_reg;
  reg  [DataW-1:0] exit_data_reg;
  reg              sender_reg;

  reg  [ HdrW-1:0] owed_headers_next;
  reg  [DataW-1:0] owed_data_next;
  reg  [ HdrW-1:0] unqueued_headers_next;
  reg  [DataW-1:0] unqueued_data_next;
  reg  [ HdrW-1:0] exit_headers_next;
  reg  [DataW-1:0] exit_data_next;

  wire             exit_start;
  wire             pacer_run;

  assign exit_start = sender_reg & ~oneway_sender;
  assign pacer_run  = oneway_sender & ~pacer_stop;

  // Pacer interval
  // The count rests at 1 while the pacer does not run, so a start or a resume waits a whole
  // interval, and an interval of 0 fires every cycle as 1 does.
  reg  [IntervalW-1:0] interval_count_reg;
  wire                 pacer_fire;

  assign pacer_fire = pacer_run & (interval_count_reg >= pacer_interval);

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_count_reg <= IntervalOne;
    end else if (!pacer_run || pacer_fire) begin
      interval_count_reg <= IntervalOne;
    end else begin
      interval_count_reg <= interval_count_reg + IntervalOne;
    end
  end

  // Pacer grant
  wire headers_covered;
  wire data_covered;

  assign headers_covered = owed_headers_reg >= pacer_headers;
  assign data_covered    = owed_data_reg >= pacer_data;

  // Exit release
  // The first cycle out of the mode takes the unqueued count, later cycles what is left.
  // Each cycle adds the queue's release and sends as much as the release field holds. The
  // count is signed: a flip before the queue was covered leaves it negative, and the queue's
  // releases are then withheld until the pacer's excess is made up.
  wire [ HdrW-1:0] exit_source_headers;
  wire [DataW-1:0] exit_source_data;
  wire [   HdrW:0] exit_sum_headers;
  wire [  DataW:0] exit_sum_data;
  wire             exit_short_headers;
  wire             exit_short_data;
  wire             exit_full_headers;
  wire             exit_full_data;

  assign exit_source_headers = exit_start ? unqueued_headers_reg : exit_headers_reg;
  assign exit_source_data = exit_start ? unqueued_data_reg : exit_data_reg;
  assign exit_sum_headers = {exit_source_headers[HdrW-1], exit_source_headers} +
      {1'b0, queue_headers};
  assign exit_sum_data = {exit_source_data[DataW-1], exit_source_data} + {1'b0, queue_data};
  assign exit_short_headers = exit_sum_headers[HdrW];
  assign exit_short_data = exit_sum_data[DataW];
  assign exit_full_headers = ~exit_short_headers & (|exit_sum_headers[HdrW-1:RelHdrW]);
  assign exit_full_data = ~exit_short_data & (|exit_sum_data[DataW-1:RelDataW]);

  // Posted releases and the next counts
  // Each branch forms its sums from registers and inputs, so that the compares above only
  // select between them.
  reg [ RelHdrW-1:0] posted_ph_next;
  reg [RelDataW-1:0] posted_pd_next;

  always @(*) begin
    if (oneway_sender) begin
      exit_headers_next = {HdrW{1'b0}};
      if (!pacer_fire) begin
        owed_headers_next = owed_headers_reg + received_headers;
        unqueued_headers_next = unqueued_headers_reg + missed_headers + queue_headers;
        posted_ph_next = {RelHdrW{1'b0}};
      end else if (headers_covered) begin
        owed_headers_next = owed_headers_reg + received_headers - pacer_headers;
        unqueued_headers_next = unqueued_headers_reg + missed_headers + queue_headers -
            pacer_headers;
        posted_ph_next = pacer_header_credits;
      end else begin
        owed_headers_next = received_headers;
        unqueued_headers_next = unqueued_headers_reg + missed_headers + queue_headers -
            owed_headers_reg;
        posted_ph_next = owed_headers_reg[RelHdrW-1:0];
      end
    end else if (exit_short_headers) begin
      owed_headers_next = owed_headers_reg + received_headers;
      unqueued_headers_next = unqueued_headers_reg + missed_headers + queue_headers;
      exit_headers_next = exit_source_headers + queue_headers;
      posted_ph_next = {RelHdrW{1'b0}};
    end else if (exit_full_headers) begin
      owed_headers_next = owed_headers_reg + received_headers - RelHdrMax;
      unqueued_headers_next = unqueued_headers_reg + missed_headers + queue_headers - RelHdrMax;
      exit_headers_next = exit_source_headers + queue_headers - RelHdrMax;
      posted_ph_next = {RelHdrW{1'b1}};
    end else begin
      owed_headers_next = owed_headers_reg + received_headers - queue_headers - exit_source_headers;
      unqueued_headers_next = unqueued_headers_reg + missed_headers - exit_source_headers;
      exit_headers_next = {HdrW{1'b0}};
      posted_ph_next = exit_sum_headers[RelHdrW-1:0];
    end
  end

  always @(*) begin
    if (oneway_sender) begin
      exit_data_next = {DataW{1'b0}};
      if (!pacer_fire) begin
        owed_data_next = owed_data_reg + received_data;
        unqueued_data_next = unqueued_data_reg + missed_data + queue_data;
        posted_pd_next = {RelDataW{1'b0}};
      end else if (data_covered) begin
        owed_data_next = owed_data_reg + received_data - pacer_data;
        unqueued_data_next = unqueued_data_reg + missed_data + queue_data - pacer_data;
        posted_pd_next = pacer_data_credits;
      end else begin
        owed_data_next = received_data;
        unqueued_data_next = unqueued_data_reg + missed_data + queue_data - owed_data_reg;
        posted_pd_next = owed_data_reg[RelDataW-1:0];
      end
    end else if (exit_short_data) begin
      owed_data_next = owed_data_reg + received_data;
      unqueued_data_next = unqueued_data_reg + missed_data + queue_data;
      exit_data_next = exit_source_data + queue_data;
      posted_pd_next = {RelDataW{1'b0}};
    end else if (exit_full_data) begin
      owed_data_next = owed_data_reg + received_data - RelDataMax;
      unqueued_data_next = unqueued_data_reg + missed_data + queue_data - RelDataMax;
      exit_data_next = exit_source_data + queue_data - RelDataMax;
      posted_pd_next = {RelDataW{1'b1}};
    end else begin
      owed_data_next = owed_data_reg + received_data - queue_data - exit_source_data;
      unqueued_data_next = unqueued_data_reg + missed_data - exit_source_data;
      exit_data_next = {DataW{1'b0}};
      posted_pd_next = exit_sum_data[RelDataW-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_headers_reg     <= {HdrW{1'b0}};
      owed_data_reg        <= {DataW{1'b0}};
      unqueued_headers_reg <= {HdrW{1'b0}};
      unqueued_data_reg    <= {DataW{1'b0}};
      exit_headers_reg     <= {HdrW{1'b0}};
      exit_data_reg        <= {DataW{1'b0}};
      sender_reg           <= 1'b0;
    end else begin
      owed_headers_reg     <= owed_headers_next;
      owed_data_reg        <= owed_data_next;
      unqueued_headers_reg <= unqueued_headers_next;
      unqueued_data_reg    <= unqueued_data_next;
      exit_headers_reg     <= exit_headers_next;
      exit_data_reg        <= exit_data_next;
      sender_reg           <= oneway_sender;
    end
  end

  // Leaving the mode waits until the queue's free space covers every credit the partner holds
  assign exit_ready = ~oneway_sender | ~(unqueued_headers_reg[HdrW-1] | unqueued_data_reg[DataW-1]);

  // Non-posted release path
  // A forwarded read releases its header from the read path, a local completion from the
  // local completer, and both may come in one cycle. Reads carry no data.
  wire [ RelHdrW-1:0] np_ph_next;
  wire [RelDataW-1:0] np_pd_next;

  assign np_ph_next = {{(RelHdrW - 1) {1'b0}}, np_release_valid} +
      {{(RelHdrW - 1) {1'b0}}, read_release_valid};
  assign np_pd_next = np_release_valid ?
      {{(RelDataW - TlpDataW) {1'b0}}, np_release_data_credits} : {RelDataW{1'b0}};

  // Release registers
  reg [ RelHdrW-1:0] release_ph_reg;
  reg [RelDataW-1:0] release_pd_reg;
  reg [ RelHdrW-1:0] release_nph_reg;
  reg [RelDataW-1:0] release_npd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_ph_reg  <= {RelHdrW{1'b0}};
      release_pd_reg  <= {RelDataW{1'b0}};
      release_nph_reg <= {RelHdrW{1'b0}};
      release_npd_reg <= {RelDataW{1'b0}};
    end else begin
      release_ph_reg  <= posted_ph_next;
      release_pd_reg  <= posted_pd_next;
      release_nph_reg <= np_ph_next;
      release_npd_reg <= np_pd_next;
    end
  end

  assign rx_release_ph  = release_ph_reg;
  assign rx_release_pd  = release_pd_reg;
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
