// Error requests, audit arrival records and counters of one port. The port's events of a
// cycle all enter its error request queue in a fixed order, so nothing waits, and those of
// arriving TLPs also enter a small merge queue that hands the audit log one record per cycle.

`include "ipn_defs.vh"

module ipn_err_port #(
    parameter integer READ_PATH_EN  = 1,
    parameter integer SOURCES       = 5,
    parameter integer STEP_W        = 8,
    parameter integer REQUEST_DEPTH = 16,
    parameter integer ARRIVAL_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,

    // Translator event
    input wire                       ev_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] ev_err_type,
    input wire [  `IPN_REASON_W-1:0] ev_reason,
    input wire                       ev_posted,
    input wire                       ev_forwarded,
    input wire [     `IPN_HDR_W-1:0] ev_header,
    input wire                       ev_epoch,

    // Completion record of the port's parser
    input wire                  cpl_valid,
    input wire [`IPN_HDR_W-1:0] cpl_header,
    input wire                  cpl_malformed,

    // Read path events of the reads issued on the port and of the port's own reads
    input wire                       read_cpl_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] read_cpl_err_type,
    input wire [  `IPN_REASON_W-1:0] read_cpl_reason,
    input wire [     `IPN_HDR_W-1:0] read_cpl_header,
    input wire                       read_cpl_epoch,
    input wire                       timeout_valid,
    input wire [     `IPN_HDR_W-1:0] timeout_header,
    input wire                       abort_valid,
    input wire [     `IPN_HDR_W-1:0] abort_header,

    // Counted without a request
    input wire                      overflow_drop,
    input wire [        STEP_W-1:0] reset_discard,
    input wire                      bme_discard,
    input wire [`IPN_CNT_COUNT-1:0] counter_clear,

    // Error requests
    output wire                       err_valid,
    input  wire                       err_ready,
    output wire [`IPN_ERR_TYPE_W-1:0] err_type,
    output wire [     `IPN_HDR_W-1:0] err_header,

    // Requests of this cycle by source, for containment
    output wire [                SOURCES-1:0] request_valid,
    output wire [SOURCES*`IPN_ERR_TYPE_W-1:0] request_type,
    output wire                               request_queued,
    output wire [    $clog2(REQUEST_DEPTH):0] request_fill,

    // Arrival records toward the audit log
    output wire                                                  rec_valid,
    output wire [2+`IPN_ERR_TYPE_W+`IPN_REASON_W+`IPN_HDR_W-1:0] rec_data,
    output wire [                                           1:0] arrival_lost,
    output wire [                       $clog2(ARRIVAL_DEPTH):0] arrival_fill,

    output wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] counters,
    output wire [                         31:0] drop_count
);

  localparam integer TypeWidth = `IPN_ERR_TYPE_W;
  localparam integer ReasonWidth = `IPN_REASON_W;
  localparam integer HeaderWidth = `IPN_HDR_W;

  // Error request sources, in the order their requests are queued
  localparam integer Sources = SOURCES;
  localparam integer SourceTranslator = 0;
  localparam integer SourceRecord = 1;
  localparam integer SourceReadCpl = 2;
  localparam integer SourceTimeout = 3;
  localparam integer SourceAbort = 4;
  localparam integer RequestWidth = TypeWidth + HeaderWidth;
  localparam integer RequestDepth = REQUEST_DEPTH;

  // Audit records: {posted, epoch, error type, reason, header}
  localparam integer RecordWidth = 2 + TypeWidth + ReasonWidth + HeaderWidth;
  localparam integer Arrivals = 3;
  localparam integer ArrivalDepth = ARRIVAL_DEPTH;

  function automatic [RecordWidth-1:0] record;
    input posted;
    input epoch;
    input [TypeWidth-1:0] error_type;
    input [ReasonWidth-1:0] reason;
    input [HeaderWidth-1:0] header;
    begin
      record = {posted, epoch, error_type, reason, header};
    end
  endfunction

  wire [TypeWidth-1:0] event_type;
  wire [TypeWidth-1:0] record_type;
  wire                 record_error;

  assign event_type   = ev_err_type;

  // Without a read path every completion that is not malformed is unexpected. With
  // one, the read path reports it.
  assign record_type  = cpl_malformed ? `IPN_ERR_MALFORMED : `IPN_ERR_UNEXPECTED_CPL;
  assign record_error = cpl_malformed || (READ_PATH_EN == 0);

  // Error requests
  wire [             Sources-1:0] source_valid;
  wire [   Sources*TypeWidth-1:0] source_type;
  wire [Sources*RequestWidth-1:0] source_entry;
  wire [             Sources-1:0] source_taken;
  wire [        RequestWidth-1:0] head;
  wire                            pop;
  wire                            request_waiting;

  assign source_valid[SourceTranslator] = ev_valid && (event_type != `IPN_ERR_NONE);
  assign source_valid[SourceRecord] = cpl_valid && record_error;
  assign source_valid[SourceReadCpl] = read_cpl_valid;
  assign source_valid[SourceTimeout] = timeout_valid;
  assign source_valid[SourceAbort] = abort_valid;
  assign source_type = {
    `IPN_ERR_COMPLETER_ABORT, `IPN_ERR_CPL_TIMEOUT, read_cpl_err_type, record_type, event_type
  };
  assign source_entry = {
    `IPN_ERR_COMPLETER_ABORT,
    abort_header,
    `IPN_ERR_CPL_TIMEOUT,
    timeout_header,
    read_cpl_err_type,
    read_cpl_header,
    record_type,
    cpl_header,
    event_type,
    ev_header
  };
  assign request_valid = source_valid;
  assign request_type = source_type;

  assign pop = err_valid && err_ready;

  // A port in reset takes no requests and loses those it holds.
  ipn_event_queue #(
      .INPUTS(Sources),
      .DEPTH (RequestDepth),
      .WIDTH (RequestWidth)
  ) u_requests (
      .clk       (clk),
      .rst_n     (port_rst_n),
      .push_valid(source_valid & {Sources{port_rst_n}}),
      .push_data (source_entry),
      .push_taken(source_taken),
      .pop       (pop),
      .head_valid(request_waiting),
      .head_data (head),
      .fill      (request_fill)
  );

  assign err_valid = port_rst_n && request_waiting;
  assign err_type = head[HeaderWidth+:TypeWidth];
  assign err_header = head[0+:HeaderWidth];
  assign request_queued = |source_taken;

  // Arrival records
  // Every arriving TLP causes one of these at most, and a port's TLPs arrive one per
  // cycle at most, so a few entries cover the difference in latency of the sources.
  wire [            Arrivals-1:0] arrival_valid;
  wire [Arrivals*RecordWidth-1:0] arrival_record;
  wire [            Arrivals-1:0] arrival_taken;
  wire [         ReasonWidth-1:0] record_reason;

  assign record_reason = cpl_malformed ? `IPN_REASON_MALFORMED : `IPN_REASON_UNEXPECTED_CPL;
  assign arrival_valid = {
    read_cpl_valid, cpl_valid && record_error, ev_valid && (ev_reason != `IPN_REASON_NONE)
  };
  assign arrival_record = {
    record(1'b0, read_cpl_epoch, read_cpl_err_type, read_cpl_reason, read_cpl_header),
    record(1'b0, 1'b0, record_type, record_reason, cpl_header),
    record(ev_posted, ev_epoch, event_type, ev_reason, ev_header)
  };

  ipn_event_queue #(
      .INPUTS(Arrivals),
      .DEPTH (ArrivalDepth),
      .WIDTH (RecordWidth)
  ) u_arrivals (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(arrival_valid),
      .push_data (arrival_record),
      .push_taken(arrival_taken),
      .pop       (1'b1),
      .head_valid(rec_valid),
      .head_data (rec_data),
      .fill      (arrival_fill)
  );

  assign arrival_lost = {1'b0, arrival_valid[0] && !arrival_taken[0]} +
      {1'b0, arrival_valid[1] && !arrival_taken[1]} +
      {1'b0, arrival_valid[2] && !arrival_taken[2]};

  // Counters
  ipn_err_counters u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .ev_valid        (ev_valid),
      .ev_err_type     (event_type),
      .ev_reason       (ev_reason),
      .ev_posted       (ev_posted),
      .ev_forwarded    (ev_forwarded),
      .cpl_valid       (cpl_valid),
      .cpl_error       (record_error),
      .cpl_err_type    (record_type),
      .ev_cpl_valid    (read_cpl_valid),
      .ev_cpl_err_type (read_cpl_err_type),
      .ev_timeout_valid(timeout_valid),
      .ev_abort_valid  (abort_valid),
      .overflow_drop   (overflow_drop),
      .reset_discard   (reset_discard),
      .bme_discard     (bme_discard),
      .err_sent        (pop),
      .counter_clear   (counter_clear),
      .counters        (counters),
      .drop_count      (drop_count)
  );

endmodule
