// Posted credit count of one class (headers or data) in the receive credits.
// It keeps the credits the partner is owed, the part of them not held by queued records, and
// what is left to return after one-way mode ends, and it registers the release. Every outcome
// is summed from registers and inputs first, and oneway_sender only picks one at the end,
// because it comes late from the live epoch.

module ipn_rx_credit_count #(
    parameter integer WIDTH = 12,
    parameter integer RELEASE_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     oneway_sender,
    input wire                     sender_before,
    input wire                     pacer_due,
    input wire [RELEASE_WIDTH-1:0] pacer_credits,
    input wire [        WIDTH-1:0] received,
    input wire [        WIDTH-1:0] missed,
    input wire [        WIDTH-1:0] queue,

    output wire [        WIDTH-1:0] owed,
    output wire                     exit_blocked,
    output wire [RELEASE_WIDTH-1:0] release_credits
);

  // Largest release one cycle carries, widened to the counts
  localparam reg [WIDTH-1:0] ReleaseMax = {{(WIDTH - RELEASE_WIDTH) {1'b0}}, {RELEASE_WIDTH{1'b1}}};

  // Owed counts what the partner sent and has not had back. Unqueued is owed less the
  // credits of this port's records still in the queue, which the exit returns at once.
  reg  [        WIDTH-1:0] owed_reg;
  reg  [        WIDTH-1:0] unqueued_reg;
  reg  [        WIDTH-1:0] exit_reg;
  reg  [RELEASE_WIDTH-1:0] release_reg;

  wire [        WIDTH-1:0] pacer;

  assign pacer = {{(WIDTH - RELEASE_WIDTH) {1'b0}}, pacer_credits};

  // Sender outcome
  // The pacer grants what it holds, or all that is owed if that is less.
  reg  [        WIDTH-1:0] sender_owed_next;
  reg  [        WIDTH-1:0] sender_unqueued_next;
  reg  [RELEASE_WIDTH-1:0] sender_release_next;
  wire                     covered;

  assign covered = owed_reg >= pacer;

  always @(*) begin
    if (!pacer_due) begin
      sender_owed_next = owed_reg + received;
      sender_unqueued_next = unqueued_reg + missed + queue;
      sender_release_next = {RELEASE_WIDTH{1'b0}};
    end else if (covered) begin
      sender_owed_next = owed_reg + received - pacer;
      sender_unqueued_next = unqueued_reg + missed + queue - pacer;
      sender_release_next = pacer_credits;
    end else begin
      sender_owed_next = received;
      sender_unqueued_next = unqueued_reg + missed + queue - owed_reg;
      sender_release_next = owed_reg[RELEASE_WIDTH-1:0];
    end
  end

  // Exit outcomes
  // The first cycle out of the mode starts from the unqueued count, later cycles from what
  // is left. Each cycle adds the queue's release and sends as much as the release field
  // holds. The count is signed: a flip before the queue was covered leaves it negative, and
  // the queue's releases are then withheld until the pacer's excess is made up. Both starts
  // are summed, and sender_before picks one, so the pick never waits for the adder.
  localparam integer Starts = 2;
  localparam integer StartLeft = 0;
  localparam integer StartUnqueued = 1;

  wire [Starts*WIDTH-1:0] start_count;
  wire [Starts*WIDTH-1:0] start_owed_next;
  wire [Starts*WIDTH-1:0] start_unqueued_next;
  wire [Starts*WIDTH-1:0] start_exit_next;
  wire [Starts*RELEASE_WIDTH-1:0] start_release_next;

  assign start_count = {unqueued_reg, exit_reg};

  genvar start;
  generate
    for (start = 0; start < Starts; start = start + 1) begin : g_start
      wire [        WIDTH-1:0] source = start_count[start*WIDTH+:WIDTH];
      wire [          WIDTH:0] sum;
      wire                     short;
      wire                     full;
      reg  [        WIDTH-1:0] owed_next;
      reg  [        WIDTH-1:0] unqueued_next;
      reg  [        WIDTH-1:0] exit_next;
      reg  [RELEASE_WIDTH-1:0] release_next;

      assign sum   = {source[WIDTH-1], source} + {1'b0, queue};
      assign short = sum[WIDTH];
      assign full  = ~short & (|sum[WIDTH-1:RELEASE_WIDTH]);

      always @(*) begin
        if (short) begin
          owed_next = owed_reg + received;
          unqueued_next = unqueued_reg + missed + queue;
          exit_next = source + queue;
          release_next = {RELEASE_WIDTH{1'b0}};
        end else if (full) begin
          owed_next = owed_reg + received - ReleaseMax;
          unqueued_next = unqueued_reg + missed + queue - ReleaseMax;
          exit_next = source + queue - ReleaseMax;
          release_next = {RELEASE_WIDTH{1'b1}};
        end else begin
          owed_next = owed_reg + received - queue - source;
          unqueued_next = unqueued_reg + missed - source;
          exit_next = {WIDTH{1'b0}};
          release_next = sum[RELEASE_WIDTH-1:0];
        end
      end

      assign start_owed_next[start*WIDTH+:WIDTH] = owed_next;
      assign start_unqueued_next[start*WIDTH+:WIDTH] = unqueued_next;
      assign start_exit_next[start*WIDTH+:WIDTH] = exit_next;
      assign start_release_next[start*RELEASE_WIDTH+:RELEASE_WIDTH] = release_next;
    end
  endgenerate

  wire [        WIDTH-1:0] exit_owed_next;
  wire [        WIDTH-1:0] exit_unqueued_next;
  wire [        WIDTH-1:0] exit_exit_next;
  wire [RELEASE_WIDTH-1:0] exit_release_next;

  assign exit_owed_next = sender_before ? start_owed_next[StartUnqueued*WIDTH+:WIDTH] :
      start_owed_next[StartLeft*WIDTH+:WIDTH];
  assign exit_unqueued_next = sender_before ? start_unqueued_next[StartUnqueued*WIDTH+:WIDTH] :
      start_unqueued_next[StartLeft*WIDTH+:WIDTH];
  assign exit_exit_next = sender_before ? start_exit_next[StartUnqueued*WIDTH+:WIDTH] :
      start_exit_next[StartLeft*WIDTH+:WIDTH];
  assign exit_release_next = sender_before ?
      start_release_next[StartUnqueued*RELEASE_WIDTH+:RELEASE_WIDTH] :
      start_release_next[StartLeft*RELEASE_WIDTH+:RELEASE_WIDTH];

  // Counts and release
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg     <= {WIDTH{1'b0}};
      unqueued_reg <= {WIDTH{1'b0}};
      exit_reg     <= {WIDTH{1'b0}};
      release_reg  <= {RELEASE_WIDTH{1'b0}};
    end else if (oneway_sender) begin
      owed_reg     <= sender_owed_next;
      unqueued_reg <= sender_unqueued_next;
      exit_reg     <= {WIDTH{1'b0}};
      release_reg  <= sender_release_next;
    end else begin
      owed_reg     <= exit_owed_next;
      unqueued_reg <= exit_unqueued_next;
      exit_reg     <= exit_exit_next;
      release_reg  <= exit_release_next;
    end
  end

  assign owed            = owed_reg;
  assign exit_blocked    = unqueued_reg[WIDTH-1];
  assign release_credits = release_reg;

endmodule
