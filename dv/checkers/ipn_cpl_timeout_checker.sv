// Assertions bound into ipn_cpl_timeout: timeouts are due, none is skipped or late

`include "ipn_defs.vh"

module ipn_cpl_timeout_checker (
    input wire                    clk,
    input wire                    rst_n,
    input wire [   `IPN_US_W-1:0] time_us,
    input wire [   `IPN_US_W-1:0] cpl_timeout_us,
    input wire [`IPN_PIECE_W:0]   tail,
    input wire [`IPN_PIECE_W:0]   retire_ptr,
    input wire                    retire,
    input wire [`IPN_PIECE_W:0]   walk_ptr,
    input wire                    walk_tag_held,
    input wire                    walk_entry_waiting,
    input wire [   `IPN_US_W-1:0] walk_issue_time,
    input wire                    walk_busy,
    input wire                    hold,
    input wire                    walk_timeout,
    input wire                    walk_release
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // Cycles a piece may sit expired at the walker, free to time out, before it is reported.
  // The unit proof gives the same bound.
  localparam int ReportBound = 2;

  int failures = 0;

  wire live = (walk_ptr != tail);
  wire [`IPN_US_W-1:0] age = time_us - walk_issue_time;
  wire expired = live && walk_tag_held && walk_entry_waiting && (age >= cpl_timeout_us);
  wire free_to_report = expired && !walk_busy && !hold;

  // Only a piece that still waits and has expired is timed out
  a_timeout_due:
  assert property (@(posedge clk) disable iff (!rst_n) walk_timeout |-> expired)
  else begin
    failures++;
    $error("a_timeout_due");
  end

  // The walker stays on a piece that holds its tag until it gives the tag up
  a_no_skip:
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && live && walk_tag_held && !walk_release && !(retire && (walk_ptr == retire_ptr))
      |=> walk_ptr == $past(walk_ptr))
  else begin
    failures++;
    $error("a_no_skip");
  end

  // An expired piece free to time out is reported within the bound
  logic [3:0] due;

  always_ff @(posedge clk) begin
    if (!rst_n || !free_to_report || walk_timeout) due <= '0;
    else if (due != '1) due <= due + 4'd1;
  end

  a_report_bound:
  assert property (@(posedge clk) disable iff (!rst_n) due <= ReportBound)
  else begin
    failures++;
    $error("a_report_bound");
  end

endmodule

bind ipn_cpl_timeout ipn_cpl_timeout_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .time_us           (time_us),
    .cpl_timeout_us    (cpl_timeout_us),
    .tail              (tail),
    .retire_ptr        (retire_ptr),
    .retire            (retire),
    .walk_ptr          (walk_ptr),
    .walk_tag_held     (walk_tag_held),
    .walk_entry_waiting(walk_entry_waiting),
    .walk_issue_time   (walk_issue_time),
    .walk_busy         (walk_busy),
    .hold              (hold),
    .walk_timeout      (walk_timeout),
    .walk_release      (walk_release)
);
