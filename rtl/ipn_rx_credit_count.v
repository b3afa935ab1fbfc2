// Posted credit count of one class (headers or data) in the receive credits.
// It keeps the credits the partner is owed, the part of them the queue does not hold, and
// what is left to return after one-way mode ends, and it registers the release. The outcomes
// in the mode and out of it are formed from registers and inputs, and oneway_sender only
// picks one at the end, because it comes late from the live epoch.
// The queue registers its release with and without a retirement and flags which one holds.
// We form every sum that takes the release for both values and let the flag pick just
// before the registers, so the select never sits in front of an adder.

module ipn_rx_credit_count #(
    parameter integer WIDTH = 12,
    parameter integer RELEASE_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     oneway_sender,
    input wire                     pacer_due,
    input wire [RELEASE_WIDTH-1:0] pacer_credits,
    input wire [        WIDTH-1:0] received,
    input wire [        WIDTH-1:0] missed,
    input wire                     retired,
    input wire [        WIDTH-1:0] queue_retired,
    input wire [        WIDTH-1:0] queue_quiet,

    output wire [        WIDTH-1:0] owed,
    output wire                     exit_blocked,
    output wire [RELEASE_WIDTH-1:0] release_credits
);

  localparam integer Options = 2;

  // Largest release one cycle carries, widened to the counts
  localparam reg [WIDTH-1:0] ReleaseMax = {{(WIDTH - RELEASE_WIDTH) {1'b0}}, {RELEASE_WIDTH{1'b1}}};

  // Owed counts what the partner sent and has not had back. Unqueued is owed less the
  // credits the queue still holds for this port (its records and receiver overflows), and
  // the exit returns it at once.
  // The exit source is what the exit release starts from in this cycle. It takes the
  // unqueued count in every cycle of the mode, so the first cycle out needs no select on
  // the late oneway_sender before its adder.
  reg  [        WIDTH-1:0] owed_reg;
  reg  [        WIDTH-1:0] unqueued_reg;
  reg  [        WIDTH-1:0] exit_source_reg;
  reg  [RELEASE_WIDTH-1:0] release_reg;

  wire [        WIDTH-1:0] pacer;

  assign pacer = {{(WIDTH - RELEASE_WIDTH) {1'b0}}, pacer_credits};

  // Sender outcome
  // The pacer grants what it holds, or all that is owed if that is less.
  reg  [        WIDTH-1:0] sender_owed_next;
  reg  [RELEASE_WIDTH-1:0] sender_release_next;
  wire                     covered;

  assign covered = owed_reg >= pacer;

  always @(*) begin
    if (!pacer_due) begin
      sender_owed_next = owed_reg + received;
      sender_release_next = {RELEASE_WIDTH{1'b0}};
    end else if (covered) begin
      sender_owed_next = owed_reg + received - pacer;
      sender_release_next = pacer_credits;
    end else begin
      sender_owed_next = received;
      sender_release_next = owed_reg[RELEASE_WIDTH-1:0];
    end
  end

  // Outcomes for each release of the queue, the quiet one first
  wire [        Options*WIDTH-1:0] queue_options;
  wire [        Options*WIDTH-1:0] sender_unqueued_options;
  wire [        Options*WIDTH-1:0] exit_owed_options;
  wire [        Options*WIDTH-1:0] exit_unqueued_options;
  wire [        Options*WIDTH-1:0] exit_source_options;
  wire [Options*RELEASE_WIDTH-1:0] exit_release_options;

  assign queue_options = {queue_retired, queue_quiet};

  genvar option;
  generate
    for (option = 0; option < Options; option = option + 1) begin : g_option
      wire [WIDTH-1:0] queue;
      reg  [WIDTH-1:0] sender_unqueued_next;

      assign queue = queue_options[option*WIDTH+:WIDTH];

      always @(*) begin
        if (!pacer_due) begin
          sender_unqueued_next = unqueued_reg + missed + queue;
        end else if (covered) begin
          sender_unqueued_next = unqueued_reg + missed + queue - pacer;
        end else begin
          sender_unqueued_next = unqueued_reg + missed + queue - owed_reg;
        end
      end

      // Exit outcome
      // Each cycle out of the mode adds the queue's release to the count the exit starts from
      // and sends as much as the release field holds. The count is signed: a flip before the
      // queue was covered leaves it negative, and the queue's releases are then withheld
      // until the pacer's excess is made up.
      wire [          WIDTH:0] exit_sum;
      wire                     exit_short;
      wire                     exit_full;
      reg  [        WIDTH-1:0] exit_owed_next;
      reg  [        WIDTH-1:0] exit_unqueued_next;
      reg  [        WIDTH-1:0] exit_source_next;
      reg  [RELEASE_WIDTH-1:0] exit_release_next;

      assign exit_sum   = {exit_source_reg[WIDTH-1], exit_source_reg} + {1'b0, queue};
      assign exit_short = exit_sum[WIDTH];
      assign exit_full  = ~exit_short & (|exit_sum[WIDTH-1:RELEASE_WIDTH]);

      always @(*) begin
        if (exit_short) begin
          exit_owed_next = owed_reg + received;
          exit_unqueued_next = unqueued_reg + missed + queue;
          exit_source_next = exit_source_reg + queue;
          exit_release_next = {RELEASE_WIDTH{1'b0}};
        end else if (exit_full) begin
          exit_owed_next = owed_reg + received - ReleaseMax;
          exit_unqueued_next = unqueued_reg + missed + queue - ReleaseMax;
          exit_source_next = exit_source_reg + queue - ReleaseMax;
          exit_release_next = {RELEASE_WIDTH{1'b1}};
        end else begin
          exit_owed_next = owed_reg + received - queue - exit_source_reg;
          exit_unqueued_next = unqueued_reg + missed - exit_source_reg;
          exit_source_next = {WIDTH{1'b0}};
          exit_release_next = exit_sum[RELEASE_WIDTH-1:0];
        end
      end

      assign sender_unqueued_options[option*WIDTH+:WIDTH] = sender_unqueued_next;
      assign exit_owed_options[option*WIDTH+:WIDTH] = exit_owed_next;
      assign exit_unqueued_options[option*WIDTH+:WIDTH] = exit_unqueued_next;
      assign exit_source_options[option*WIDTH+:WIDTH] = exit_source_next;
      assign exit_release_options[option*RELEASE_WIDTH+:RELEASE_WIDTH] = exit_release_next;
    end
  endgenerate

  // Outcome of the release that holds
  wire [        WIDTH-1:0] sender_unqueued_chosen;
  wire [        WIDTH-1:0] exit_owed_chosen;
  wire [        WIDTH-1:0] exit_unqueued_chosen;
  wire [        WIDTH-1:0] exit_source_chosen;
  wire [RELEASE_WIDTH-1:0] exit_release_chosen;

  assign sender_unqueued_chosen = retired ? sender_unqueued_options[WIDTH+:WIDTH] :
      sender_unqueued_options[0+:WIDTH];
  assign exit_owed_chosen = retired ? exit_owed_options[WIDTH+:WIDTH] : exit_owed_options[0+:WIDTH];
  assign exit_unqueued_chosen = retired ? exit_unqueued_options[WIDTH+:WIDTH] :
      exit_unqueued_options[0+:WIDTH];
  assign exit_source_chosen = retired ? exit_source_options[WIDTH+:WIDTH] :
      exit_source_options[0+:WIDTH];
  assign exit_release_chosen = retired ? exit_release_options[RELEASE_WIDTH+:RELEASE_WIDTH] :
      exit_release_options[0+:RELEASE_WIDTH];

  // Counts and release
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg        <= {WIDTH{1'b0}};
      unqueued_reg    <= {WIDTH{1'b0}};
      exit_source_reg <= {WIDTH{1'b0}};
      release_reg     <= {RELEASE_WIDTH{1'b0}};
    end else if (oneway_sender) begin
      owed_reg        <= sender_owed_next;
      unqueued_reg    <= sender_unqueued_chosen;
      exit_source_reg <= sender_unqueued_chosen;
      release_reg     <= sender_release_next;
    end else begin
      owed_reg        <= exit_owed_chosen;
      unqueued_reg    <= exit_unqueued_chosen;
      exit_source_reg <= exit_source_chosen;
      release_reg     <= exit_release_chosen;
    end
  end

  assign owed            = owed_reg;
  assign exit_blocked    = unqueued_reg[WIDTH-1];
  assign release_credits = release_reg;

endmodule
