// End marks of the tracker's requests. A completer's UR or CA, a timeout or a dead entry
// ends its request, the first one in time decides the request's status, and the mark names
// the request's serial for one cycle so that every piece of it can be marked ended. A piece
// issued for a request that has already ended inherits the mark.

`include "ipn_defs.vh"

module ipn_end_marks (
    input wire clk,
    input wire rst_n,

    // Issue of this cycle
    input  wire                         alloc_valid,
    input  wire                         alloc_dead,
    input  wire                         alloc_first,
    input  wire [`IPN_REQ_SERIAL_W-1:0] alloc_serial,
    output wire                         alloc_inherits,
    output wire [                  1:0] alloc_status,

    // Commit that failed its piece
    input wire                         commit_failure,
    input wire [`IPN_CPL_STATUS_W-1:0] commit_status,
    input wire [`IPN_REQ_SERIAL_W-1:0] commit_serial,
    input wire                         commit_ended,

    // Timeout of the walker's piece
    input wire                         walk_timeout,
    input wire [`IPN_REQ_SERIAL_W-1:0] walk_serial,
    input wire                         walk_ended,

    output wire                         mark_valid,
    output wire                         mark_first,
    output wire [`IPN_REQ_SERIAL_W-1:0] mark_serial,
    output wire [                  1:0] mark_status,

    output wire                         end_valid,
    output wire [`IPN_REQ_SERIAL_W-1:0] end_serial
);

  localparam reg [1:0] StatusUr = 2'd1;
  localparam reg [1:0] StatusCa = 2'd2;
  localparam reg [1:0] StatusAbort = 2'd3;

  // The candidates are looked up before the commit decides, so the commit's decision only
  // picks among them.
  reg mark_valid_reg;
  reg mark_first_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] mark_serial_reg;
  reg [1:0] mark_status_reg;
  reg end_valid_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] end_serial_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] last_serial_reg;
  reg last_ended_reg;
  reg [1:0] last_status_reg;

  wire mark_hits_alloc = mark_valid_reg & (mark_serial_reg == alloc_serial);
  assign alloc_inherits = ~alloc_first & (last_ended_reg | mark_hits_alloc);
  assign alloc_status   = (mark_hits_alloc & mark_first_reg) ? mark_status_reg : last_status_reg;

  wire commit_first = ~commit_ended;
  wire walk_first = ~walk_ended;
  wire dead_failure = alloc_valid & alloc_dead & ~commit_failure & ~walk_timeout;
  wire fail_now = commit_failure | walk_timeout | dead_failure;
  wire [`IPN_REQ_SERIAL_W-1:0] fail_serial = commit_failure ? commit_serial :
      walk_timeout ? walk_serial : alloc_serial;
  wire fail_first = commit_failure ? commit_first : walk_timeout ? walk_first : ~alloc_inherits;
  wire [1:0] fail_status = ~commit_failure ? StatusAbort :
      (commit_status == `IPN_CPL_UR) ? StatusUr : StatusCa;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_reg <= 1'b0;
      end_valid_reg  <= 1'b0;
      last_ended_reg <= 1'b0;
    end else begin
      mark_valid_reg <= fail_now;
      end_valid_reg  <= commit_failure ? commit_first : (walk_timeout & walk_first);
      if (alloc_valid) begin
        last_ended_reg <= alloc_inherits;
      end else if (mark_valid_reg & (mark_serial_reg == last_serial_reg)) begin
        last_ended_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    mark_first_reg  <= fail_first;
    mark_serial_reg <= fail_serial;
    mark_status_reg <= fail_status;
    end_serial_reg  <= fail_serial;
    if (alloc_valid) begin
      last_serial_reg <= alloc_serial;
      last_status_reg <= alloc_status;
    end else if (mark_valid_reg & mark_first_reg & (mark_serial_reg == last_serial_reg)) begin
      last_status_reg <= mark_status_reg;
    end
  end

  assign mark_valid  = mark_valid_reg;
  assign mark_first  = mark_first_reg;
  assign mark_serial = mark_serial_reg;
  assign mark_status = mark_status_reg;
  assign end_valid   = end_valid_reg;
  assign end_serial  = end_serial_reg;

endmodule
