// Completion timeout proof: the walker reports an expired piece within its bound

`include "ipn_defs.vh"

module ipn_cpl_timeout_harness #(
    // Cycles a piece may sit expired at the walker, free to time out, before it is reported
    parameter integer REPORT_BOUND = 2,
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                 time_step,
    input wire [`IPN_US_W-1:0] cpl_timeout_in,

    input wire                  alloc_valid,
    input wire [`IPN_TAG_W-1:0] alloc_tag,
    input wire                  retire_valid,
    input wire                  complete_valid,
    input wire [`IPN_PIECE_W-1:0] complete_index,
    input wire                  flush_valid,
    input wire [`IPN_PIECE_W-1:0] flush_index,
    input wire                  walk_busy,
    input wire                  hold
);

  localparam integer Pieces = `IPN_PIECES;
  localparam integer IndexW = `IPN_PIECE_W;
  localparam integer UsW = `IPN_US_W;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Time runs forward by at most one microsecond a cycle, and the timeout is fixed. Short
  // timeouts are allowed too, so that the bounded part reaches an expiry.
  reg [UsW-1:0] time_reg;
  reg [UsW-1:0] cpl_timeout_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg        <= 0;
      cpl_timeout_reg <= cpl_timeout_in;
    end else begin
      time_reg <= time_reg + {{(UsW - 1) {1'b0}}, time_step};
    end
  end
  always @* assume (cpl_timeout_reg <= `IPN_CPL_TIMEOUT_MAX);

  // Ring of pieces as the tracker keeps it: each holds its tag and waits from issue until its
  // data is in or it is flushed. A completion frees the tag, a flush keeps it for quarantine.
  reg  [IndexW:0] tail_reg;
  reg  [IndexW:0] retire_reg;
  reg  [Pieces-1:0] held_reg;
  reg  [Pieces-1:0] waiting_reg;
  reg  [UsW-1:0] issue_reg [0:Pieces-1];
  reg  [`IPN_TAG_W-1:0] tag_reg [0:Pieces-1];

  wire [IndexW:0] walk_ptr;
  wire [IndexW-1:0] walk_index;
  wire walk_timeout;
  wire walk_release;
  wire [IndexW:0] live_count = tail_reg - retire_reg;
  wire [IndexW-1:0] tail_index = tail_reg[IndexW-1:0];
  wire [IndexW-1:0] retire_index = retire_reg[IndexW-1:0];

  function automatic is_live(input [IndexW-1:0] index);
    reg [IndexW:0] offset;
    begin
      offset  = {1'b0, index - retire_index};
      is_live = (offset < live_count);
    end
  endfunction

  // A piece retires once its tag is back and the walker is past it or it never waited
  always @* begin
    if (alloc_valid) begin
      assume (live_count < Pieces);
    end
    if (retire_valid) begin
      assume ((live_count != 0) && !held_reg[retire_index]);
    end
    if (complete_valid) begin
      assume (is_live(complete_index) && waiting_reg[complete_index]);
    end
    if (flush_valid) begin
      assume (is_live(flush_index) && waiting_reg[flush_index]);
    end
    if (complete_valid && flush_valid) begin
      assume (complete_index != flush_index);
    end
  end

  // No piece waits so long that its age wraps. The longest timeout is 50 ms, and nothing
  // holds the walker for 15 ms more.
  localparam reg [UsW-1:0] AgeLimit = 16'd65000;
  integer waited;
  always @* begin
    for (waited = 0; waited < Pieces; waited = waited + 1) begin
      if (waiting_reg[waited]) begin
        assume ((time_reg - issue_reg[waited]) <= AgeLimit);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg    <= 0;
      retire_reg  <= 0;
      held_reg    <= 0;
      waiting_reg <= 0;
    end else begin
      tail_reg   <= tail_reg + {{IndexW{1'b0}}, alloc_valid};
      retire_reg <= retire_reg + {{IndexW{1'b0}}, retire_valid};
      if (walk_release) begin
        held_reg[walk_index]    <= 1'b0;
        waiting_reg[walk_index] <= 1'b0;
      end
      if (complete_valid) begin
        held_reg[complete_index]    <= 1'b0;
        waiting_reg[complete_index] <= 1'b0;
      end
      if (flush_valid) begin
        waiting_reg[flush_index] <= 1'b0;
      end
      if (alloc_valid) begin
        held_reg[tail_index]    <= 1'b1;
        waiting_reg[tail_index] <= 1'b1;
        issue_reg[tail_index]   <= time_reg;
        tag_reg[tail_index]     <= alloc_tag;
      end
    end
  end

  // The piece at the walker, and how long it has been due
  wire walk_live = is_live(walk_index) && (walk_ptr != tail_reg);
  wire [UsW-1:0] walk_age = time_reg - issue_reg[walk_index];
  wire walk_expired = walk_live && held_reg[walk_index] && waiting_reg[walk_index] &&
      (walk_age >= cpl_timeout_reg);
  wire walk_free = walk_expired && !walk_busy && !hold && !complete_valid && !flush_valid;

  reg [3:0] due_reg;
  always @(posedge clk) begin
    if (!rst_n || !walk_free || walk_timeout) begin
      due_reg <= 0;
    end else if (due_reg != 4'hF) begin
      due_reg <= due_reg + 4'd1;
    end
  end

  // Walker position that must stay for the next cycle
  reg stay_reg;
  reg [IndexW:0] stay_ptr_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      stay_reg <= 1'b0;
    end else begin
      stay_reg <= walk_live && held_reg[walk_index] && !walk_release;
    end
    stay_ptr_reg <= walk_ptr;
  end

  // Invariants of the ring, so that induction closes
  wire [IndexW:0] walked = walk_ptr - retire_reg;
  reg ring_ok;
  integer index;
  always @* begin
    ring_ok = (live_count <= Pieces) && (walked <= live_count);
    for (index = 0; index < Pieces; index = index + 1) begin
      if (!is_live(index) && (held_reg[index] || waiting_reg[index])) begin
        ring_ok = 1'b0;
      end
      if (waiting_reg[index] && !held_reg[index]) begin
        ring_ok = 1'b0;
      end
      // Every piece the walker has passed has given its tag back
      if (is_live(index) && ({1'b0, index[IndexW-1:0] - retire_index} < walked) &&
          held_reg[index]) begin
        ring_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (ring_ok);
      end
      // Reported within the bound
      a_report_bound : assert (due_reg <= REPORT_BOUND);
      // Only an expired piece that still waits is reported
      if (walk_timeout) begin
        a_timeout_due : assert (walk_expired);
      end
      // The walker never steps over a piece that holds its tag
      if (stay_reg) begin
        a_no_skip : assert (walk_ptr == stay_ptr_reg);
      end
    end
  end

  ipn_cpl_timeout dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_us           (time_reg),
      .cpl_timeout_us    (cpl_timeout_reg),
      .cpl_cfg_bus       ({`IPN_BUS_W{1'b0}}),
      .cpl_cfg_device    ({`IPN_DEVICE_W{1'b0}}),
      .tail              (tail_reg),
      .retire_ptr        (retire_reg),
      .retire            (retire_valid),
      .alloc_valid       (alloc_valid),
      .alloc_addr        ({`IPN_ADDR_W{1'b0}}),
      .alloc_length      ({`IPN_LEN_W{1'b0}}),
      .alloc_first_be    ({`IPN_BE_W{1'b0}}),
      .alloc_last_be     ({`IPN_BE_W{1'b0}}),
      .alloc_tc          ({`IPN_TC_W{1'b0}}),
      .alloc_attr        ({`IPN_ATTR_W{1'b0}}),
      .alloc_epoch       (1'b0),
      .alloc_serial      ({`IPN_REQ_SERIAL_W{1'b0}}),
      .walk_ptr          (walk_ptr),
      .walk_index        (walk_index),
      .walk_tag_held     (held_reg[walk_index]),
      .walk_entry_waiting(waiting_reg[walk_index]),
      .walk_issue_time   (issue_reg[walk_index]),
      .walk_tag          (tag_reg[walk_index]),
      .walk_busy         (walk_busy),
      .hold              (hold),
      .walk_timeout      (walk_timeout),
      .walk_serial       (),
      .walk_release      (walk_release),
      .quarantine_valid  (),
      .quarantine_tag    (),
      .ev_timeout_valid  (),
      .ev_timeout_header (),
      .ev_timeout_epoch  ()
  );

endmodule
