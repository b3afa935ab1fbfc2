// Error requests, per-port counters, the containment state and the feed of the audit log.
// A port's events come from its translator, its parser's completion records and the read
// paths, possibly all in one cycle. Each goes into the port's 16-deep error request queue,
// which takes them all in a fixed order, and those of arriving TLPs also into a small
// merge queue that hands the audit log one record per cycle. Timeouts, discards,
// containment entry and commits share a slow queue that waits for a free slot of the log.

`include "ipn_defs.vh"

module ipn_err_contain #(
    parameter integer READ_PATH_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire host_rst_n,
    input wire secure_rst_n,

    // translator events
    input wire                       host_ev_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] host_ev_err_type,
    input wire [  `IPN_REASON_W-1:0] host_ev_reason,
    input wire                       host_ev_posted,
    input wire                       host_ev_forwarded,
    input wire [     `IPN_HDR_W-1:0] host_ev_header,
    input wire                       host_ev_epoch,
    input wire                       secure_ev_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] secure_ev_err_type,
    input wire [  `IPN_REASON_W-1:0] secure_ev_reason,
    input wire                       secure_ev_posted,
    input wire                       secure_ev_forwarded,
    input wire [     `IPN_HDR_W-1:0] secure_ev_header,
    input wire                       secure_ev_epoch,

    // completion records
    input wire                  host_cpl_valid,
    input wire [`IPN_HDR_W-1:0] host_cpl_header,
    input wire                  host_cpl_malformed,
    input wire                  secure_cpl_valid,
    input wire [`IPN_HDR_W-1:0] secure_cpl_header,
    input wire                  secure_cpl_malformed,

    // read path events of the reads issued on the port (cpl, timeout) and of the port's
    // own reads (abort)
    input wire                       host_ev_cpl_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] host_ev_cpl_err_type,
    input wire [  `IPN_REASON_W-1:0] host_ev_cpl_reason,
    input wire [     `IPN_HDR_W-1:0] host_ev_cpl_header,
    input wire                       host_ev_cpl_epoch,
    input wire                       host_ev_timeout_valid,
    input wire [     `IPN_HDR_W-1:0] host_ev_timeout_header,
    input wire                       host_ev_timeout_epoch,
    input wire                       host_ev_abort_valid,
    input wire [     `IPN_HDR_W-1:0] host_ev_abort_header,
    input wire                       host_ev_abort_epoch,
    input wire                       secure_ev_cpl_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] secure_ev_cpl_err_type,
    input wire [  `IPN_REASON_W-1:0] secure_ev_cpl_reason,
    input wire [     `IPN_HDR_W-1:0] secure_ev_cpl_header,
    input wire                       secure_ev_cpl_epoch,
    input wire                       secure_ev_timeout_valid,
    input wire [     `IPN_HDR_W-1:0] secure_ev_timeout_header,
    input wire                       secure_ev_timeout_epoch,
    input wire                       secure_ev_abort_valid,
    input wire [     `IPN_HDR_W-1:0] secure_ev_abort_header,
    input wire                       secure_ev_abort_epoch,

    // posted queue discards
    input wire       h2s_discard_valid,
    input wire [6:0] h2s_discard_count,
    input wire       h2s_discard_cause_egress,
    input wire       s2h_discard_valid,
    input wire [6:0] s2h_discard_count,
    input wire       s2h_discard_cause_egress,
    input wire       host_bme_discard,
    input wire       secure_bme_discard,

    // management
    input wire                      live_epoch,
    input wire [              31:0] contain_mask,
    input wire                      contain_exit,
    input wire [`IPN_CNT_COUNT-1:0] host_counter_clear,
    input wire [`IPN_CNT_COUNT-1:0] secure_counter_clear,

    // error requests
    output wire                       m_host_err_valid,
    input  wire                       m_host_err_ready,
    output wire [`IPN_ERR_TYPE_W-1:0] m_host_err_type,
    output wire [     `IPN_HDR_W-1:0] m_host_err_header,
    output wire                       m_secure_err_valid,
    input  wire                       m_secure_err_ready,
    output wire [`IPN_ERR_TYPE_W-1:0] m_secure_err_type,
    output wire [     `IPN_HDR_W-1:0] m_secure_err_header,

    // audit log records
    output wire                       host_rec_valid,
    output wire [     `IPN_HDR_W-1:0] host_rec_header,
    output wire [  `IPN_REASON_W-1:0] host_rec_reason,
    output wire [`IPN_ERR_TYPE_W-1:0] host_rec_err_type,
    output wire                       host_rec_epoch,
    output wire                       host_rec_posted,
    output wire                       secure_rec_valid,
    output wire [     `IPN_HDR_W-1:0] secure_rec_header,
    output wire [  `IPN_REASON_W-1:0] secure_rec_reason,
    output wire [`IPN_ERR_TYPE_W-1:0] secure_rec_err_type,
    output wire                       secure_rec_epoch,
    output wire                       secure_rec_posted,
    output wire                       slow_rec_valid,
    input  wire                       slow_rec_ready,
    output wire [     `IPN_HDR_W-1:0] slow_rec_header,
    output wire [  `IPN_REASON_W-1:0] slow_rec_reason,
    output wire [`IPN_ERR_TYPE_W-1:0] slow_rec_err_type,
    output wire                       slow_rec_port,
    output wire                       slow_rec_epoch,
    output wire                       slow_rec_posted,
    output wire [                3:0] rec_lost_count,
    input  wire                       log_written,
    input  wire                       log_drop_event,

    // status
    output wire                                 containment,
    output wire [          `IPN_ERR_TYPE_W-1:0] contain_cause,
    output wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] host_counters,
    output wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] secure_counters,
    output wire [                         31:0] host_drop_count,
    output wire [                         31:0] secure_drop_count,
    output wire [                          7:0] irq_events
);

  localparam integer Ports = 2;
  localparam integer TypeWidth = `IPN_ERR_TYPE_W;
  localparam integer ReasonWidth = `IPN_REASON_W;
  localparam integer HeaderWidth = `IPN_HDR_W;
  localparam integer StepWidth = 8;
  localparam reg [31:0] AlwaysContain = 32'd1 << `IPN_ERR_RECEIVER_OVERFLOW;

  // Error request sources of a port, in the order their requests are queued
  localparam integer Sources = 5;
  localparam integer RequestDepth = 16;

  // Audit records: {posted, epoch, error type, reason, header}, and the slow ones with the
  // port on top
  localparam integer RecordWidth = 2 + TypeWidth + ReasonWidth + HeaderWidth;
  localparam integer SlowWidth = RecordWidth + 1;
  localparam integer ArrivalDepth = 8;
  localparam integer SlowInputs = 6;
  localparam integer SlowDepth = 8;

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

  function automatic [2:0] ones;
    input [SlowInputs-1:0] bits;
    integer i;
    begin
      ones = 3'd0;
      for (i = 0; i < SlowInputs; i = i + 1) begin
        ones = ones + {2'd0, bits[i]};
      end
    end
  endfunction

  // Port views, index 0 host and 1 secure
  wire [                          Ports-1:0] port_rst_n;
  wire [                          Ports-1:0] ev_valid;
  wire [                Ports*TypeWidth-1:0] ev_err_type;
  wire [              Ports*ReasonWidth-1:0] ev_reason;
  wire [                          Ports-1:0] ev_posted;
  wire [                          Ports-1:0] ev_forwarded;
  wire [              Ports*HeaderWidth-1:0] ev_header;
  wire [                          Ports-1:0] ev_epoch;
  wire [                          Ports-1:0] cpl_valid;
  wire [              Ports*HeaderWidth-1:0] cpl_header;
  wire [                          Ports-1:0] cpl_malformed;
  wire [                          Ports-1:0] read_cpl_valid;
  wire [                Ports*TypeWidth-1:0] read_cpl_err_type;
  wire [              Ports*ReasonWidth-1:0] read_cpl_reason;
  wire [              Ports*HeaderWidth-1:0] read_cpl_header;
  wire [                          Ports-1:0] read_cpl_epoch;
  wire [                          Ports-1:0] timeout_valid;
  wire [              Ports*HeaderWidth-1:0] timeout_header;
  wire [                          Ports-1:0] abort_valid;
  wire [              Ports*HeaderWidth-1:0] abort_header;
  wire [                          Ports-1:0] bme_discard;
  wire [           Ports*`IPN_CNT_COUNT-1:0] counter_clear;
  wire [                          Ports-1:0] err_ready;
  wire [                          Ports-1:0] err_valid;
  wire [                Ports*TypeWidth-1:0] err_type;
  wire [              Ports*HeaderWidth-1:0] err_header;
  wire [Ports*`IPN_CNT_COUNT*`IPN_CNT_W-1:0] counters;
  wire [                          Ports-1:0] request_queued;
  wire [                  Ports*Sources-1:0] request_valid;
  wire [        Ports*Sources*TypeWidth-1:0] request_type;
  wire [                       Ports*32-1:0] drop_counts;
  wire [                          Ports-1:0] rec_valid;
  wire [              Ports*RecordWidth-1:0] rec_data;
  wire [                        Ports*2-1:0] arrival_lost;

  assign port_rst_n          = {secure_rst_n, host_rst_n};
  assign ev_valid            = {secure_ev_valid, host_ev_valid};
  assign ev_err_type         = {secure_ev_err_type, host_ev_err_type};
  assign ev_reason           = {secure_ev_reason, host_ev_reason};
  assign ev_posted           = {secure_ev_posted, host_ev_posted};
  assign ev_forwarded        = {secure_ev_forwarded, host_ev_forwarded};
  assign ev_header           = {secure_ev_header, host_ev_header};
  assign ev_epoch            = {secure_ev_epoch, host_ev_epoch};
  assign cpl_valid           = {secure_cpl_valid, host_cpl_valid};
  assign cpl_header          = {secure_cpl_header, host_cpl_header};
  assign cpl_malformed       = {secure_cpl_malformed, host_cpl_malformed};
  assign read_cpl_valid      = {secure_ev_cpl_valid, host_ev_cpl_valid};
  assign read_cpl_err_type   = {secure_ev_cpl_err_type, host_ev_cpl_err_type};
  assign read_cpl_reason     = {secure_ev_cpl_reason, host_ev_cpl_reason};
  assign read_cpl_header     = {secure_ev_cpl_header, host_ev_cpl_header};
  assign read_cpl_epoch      = {secure_ev_cpl_epoch, host_ev_cpl_epoch};
  assign timeout_valid       = {secure_ev_timeout_valid, host_ev_timeout_valid};
  assign timeout_header      = {secure_ev_timeout_header, host_ev_timeout_header};
  assign abort_valid         = {secure_ev_abort_valid, host_ev_abort_valid};
  assign abort_header        = {secure_ev_abort_header, host_ev_abort_header};
  assign bme_discard         = {secure_bme_discard, host_bme_discard};
  assign counter_clear       = {secure_counter_clear, host_counter_clear};
  assign err_ready           = {m_secure_err_ready, m_host_err_ready};

  assign m_host_err_valid    = err_valid[0];
  assign m_host_err_type     = err_type[0+:TypeWidth];
  assign m_host_err_header   = err_header[0+:HeaderWidth];
  assign m_secure_err_valid  = err_valid[1];
  assign m_secure_err_type   = err_type[TypeWidth+:TypeWidth];
  assign m_secure_err_header = err_header[HeaderWidth+:HeaderWidth];
  assign host_counters       = counters[0+:`IPN_CNT_COUNT*`IPN_CNT_W];
  assign secure_counters     = counters[`IPN_CNT_COUNT*`IPN_CNT_W+:`IPN_CNT_COUNT*`IPN_CNT_W];
  assign host_drop_count     = drop_counts[0+:32];
  assign secure_drop_count   = drop_counts[32+:32];

  // The abort's own epoch is not logged, because an abort writes no audit record.
  wire unused_abort_epoch = ^{host_ev_abort_epoch, secure_ev_abort_epoch};

  // Reset discards, credited to the port whose reset caused them
  wire [StepWidth-1:0] h2s_discarded;
  wire [StepWidth-1:0] s2h_discarded;
  wire [StepWidth-1:0] host_reset_discard;
  wire [StepWidth-1:0] secure_reset_discard;

  assign h2s_discarded = h2s_discard_valid ? {1'b0, h2s_discard_count} : {StepWidth{1'b0}};
  assign s2h_discarded = s2h_discard_valid ? {1'b0, s2h_discard_count} : {StepWidth{1'b0}};
  assign host_reset_discard = (h2s_discard_cause_egress ? {StepWidth{1'b0}} : h2s_discarded) +
      (s2h_discard_cause_egress ? s2h_discarded : {StepWidth{1'b0}});
  assign secure_reset_discard = (h2s_discard_cause_egress ? h2s_discarded : {StepWidth{1'b0}}) +
      (s2h_discard_cause_egress ? {StepWidth{1'b0}} : s2h_discarded);

  wire [Ports*StepWidth-1:0] reset_discard;
  assign reset_discard = {secure_reset_discard, host_reset_discard};

  // One-way overflow drops
  // A drop is reported by the sender's translator as an overflow without an error type
  // and is counted on the other port, the receiver.
  wire host_overflow_drop;
  wire secure_overflow_drop;

  assign host_overflow_drop = secure_ev_valid && (secure_ev_reason == `IPN_REASON_OVERFLOW) &&
      (secure_ev_err_type == `IPN_ERR_NONE);
  assign secure_overflow_drop = host_ev_valid && (host_ev_reason == `IPN_REASON_OVERFLOW) &&
      (host_ev_err_type == `IPN_ERR_NONE);

  wire [Ports-1:0] overflow_drop;
  assign overflow_drop = {secure_overflow_drop, host_overflow_drop};

  // Error requests, arrival records and counters of each port
  genvar port;
  generate
    for (port = 0; port < Ports; port = port + 1) begin : g_port
      // Seen by the checker
      wire [           Sources-1:0] source_valid;
      wire [$clog2(RequestDepth):0] request_fill;
      wire [$clog2(ArrivalDepth):0] arrival_fill;

      assign request_valid[port*Sources+:Sources] = source_valid;

      ipn_err_port #(
          .READ_PATH_EN (READ_PATH_EN),
          .SOURCES      (Sources),
          .STEP_W       (StepWidth),
          .REQUEST_DEPTH(RequestDepth),
          .ARRIVAL_DEPTH(ArrivalDepth)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .port_rst_n       (port_rst_n[port]),
          .ev_valid         (ev_valid[port]),
          .ev_err_type      (ev_err_type[port*TypeWidth+:TypeWidth]),
          .ev_reason        (ev_reason[port*ReasonWidth+:ReasonWidth]),
          .ev_posted        (ev_posted[port]),
          .ev_forwarded     (ev_forwarded[port]),
          .ev_header        (ev_header[port*HeaderWidth+:HeaderWidth]),
          .ev_epoch         (ev_epoch[port]),
          .cpl_valid        (cpl_valid[port]),
          .cpl_header       (cpl_header[port*HeaderWidth+:HeaderWidth]),
          .cpl_malformed    (cpl_malformed[port]),
          .read_cpl_valid   (read_cpl_valid[port]),
          .read_cpl_err_type(read_cpl_err_type[port*TypeWidth+:TypeWidth]),
          .read_cpl_reason  (read_cpl_reason[port*ReasonWidth+:ReasonWidth]),
          .read_cpl_header  (read_cpl_header[port*HeaderWidth+:HeaderWidth]),
          .read_cpl_epoch   (read_cpl_epoch[port]),
          .timeout_valid    (timeout_valid[port]),
          .timeout_header   (timeout_header[port*HeaderWidth+:HeaderWidth]),
          .abort_valid      (abort_valid[port]),
          .abort_header     (abort_header[port*HeaderWidth+:HeaderWidth]),
          .overflow_drop    (overflow_drop[port]),
          .reset_discard    (reset_discard[port*StepWidth+:StepWidth]),
          .bme_discard      (bme_discard[port]),
          .counter_clear    (counter_clear[port*`IPN_CNT_COUNT+:`IPN_CNT_COUNT]),
          .err_valid        (err_valid[port]),
          .err_ready        (err_ready[port]),
          .err_type         (err_type[port*TypeWidth+:TypeWidth]),
          .err_header       (err_header[port*HeaderWidth+:HeaderWidth]),
          .request_valid    (source_valid),
          .request_type     (request_type[port*Sources*TypeWidth+:Sources*TypeWidth]),
          .request_queued   (request_queued[port]),
          .request_fill     (request_fill),
          .rec_valid        (rec_valid[port]),
          .rec_data         (rec_data[port*RecordWidth+:RecordWidth]),
          .arrival_lost     (arrival_lost[port*2+:2]),
          .arrival_fill     (arrival_fill),
          .counters         (counters[port*`IPN_CNT_COUNT*`IPN_CNT_W+:`IPN_CNT_COUNT*`IPN_CNT_W]),
          .drop_count       (drop_counts[port*32+:32])
      );

      // The fill levels are watched by the checker only
      wire unused_fill = ^{request_fill, arrival_fill};
    end
  endgenerate

  assign host_rec_valid      = rec_valid[0];
  assign host_rec_header     = rec_data[0+:HeaderWidth];
  assign host_rec_reason     = rec_data[HeaderWidth+:ReasonWidth];
  assign host_rec_err_type   = rec_data[HeaderWidth+ReasonWidth+:TypeWidth];
  assign host_rec_epoch      = rec_data[RecordWidth-2];
  assign host_rec_posted     = rec_data[RecordWidth-1];
  assign secure_rec_valid    = rec_valid[1];
  assign secure_rec_header   = rec_data[RecordWidth+:HeaderWidth];
  assign secure_rec_reason   = rec_data[RecordWidth+HeaderWidth+:ReasonWidth];
  assign secure_rec_err_type = rec_data[RecordWidth+HeaderWidth+ReasonWidth+:TypeWidth];
  assign secure_rec_epoch    = rec_data[2*RecordWidth-2];
  assign secure_rec_posted   = rec_data[2*RecordWidth-1];

  // Containment
  // The first containing source in queue order, host before secure, names the cause.
  wire    [             31:0] mask;
  wire    [Ports*Sources-1:0] contains;
  wire                        enter;
  reg     [    TypeWidth-1:0] enter_type;
  reg                         enter_port;
  reg                         containment_reg;
  reg     [    TypeWidth-1:0] contain_cause_reg;
  integer                     source;

  assign mask = contain_mask | AlwaysContain;

  genvar index;
  generate
    for (index = 0; index < Ports * Sources; index = index + 1) begin : g_contains
      assign contains[index] = request_valid[index] &&
          mask[request_type[index*TypeWidth+:TypeWidth]];
    end
  endgenerate

  assign enter = |contains;

  always @* begin
    enter_type = {TypeWidth{1'b0}};
    enter_port = 1'b0;
    for (source = Ports * Sources - 1; source >= 0; source = source - 1) begin
      if (contains[source]) begin
        enter_type = request_type[source*TypeWidth+:TypeWidth];
        enter_port = (source >= Sources);
      end
    end
  end

  // An exit together with a containing error keeps containment and its first cause.
  always @(posedge clk) begin
    if (!rst_n) begin
      containment_reg   <= 1'b0;
      contain_cause_reg <= {TypeWidth{1'b0}};
    end else if (!containment_reg) begin
      if (enter) begin
        containment_reg   <= 1'b1;
        contain_cause_reg <= enter_type;
      end
    end else if (contain_exit && !enter) begin
      containment_reg <= 1'b0;
    end
  end

  assign containment   = containment_reg;
  assign contain_cause = contain_cause_reg;

  // Slow records
  // Timeouts, discards, containment entry and commits may wait for a write slot of the
  // log. A discard record stands for all the records of its port discarded in that cycle
  // and carries their number in header bits 7:0. A commit is seen as the live epoch
  // changing, and its record carries the new epoch.
  reg  epoch_seen_reg;
  wire commit_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen_reg <= 1'b0;
    end else begin
      epoch_seen_reg <= live_epoch;
    end
  end

  assign commit_record = (live_epoch != epoch_seen_reg);

  wire [               Ports-1:0] discard_record;
  wire [   Ports*HeaderWidth-1:0] discard_header;
  wire [          SlowInputs-1:0] slow_valid;
  wire [SlowInputs*SlowWidth-1:0] slow_entry;
  wire [          SlowInputs-1:0] slow_taken;
  wire [           SlowWidth-1:0] slow_head;
  wire [                     3:0] slow_fill;
  wire                            contain_record;

  // Discard records are built a cycle late from registered counts.
  reg  [     Ports*StepWidth-1:0] discard_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_count_reg <= {(Ports * StepWidth) {1'b0}};
    end else begin
      discard_count_reg <= {
        secure_reset_discard + {{(StepWidth - 1) {1'b0}}, secure_bme_discard},
        host_reset_discard + {{(StepWidth - 1) {1'b0}}, host_bme_discard}
      };
    end
  end

  assign discard_record = {
    discard_count_reg[StepWidth+:StepWidth] != 0, discard_count_reg[0+:StepWidth] != 0
  };
  assign discard_header = {
    {(HeaderWidth - StepWidth) {1'b0}},
    discard_count_reg[StepWidth+:StepWidth],
    {(HeaderWidth - StepWidth) {1'b0}},
    discard_count_reg[0+:StepWidth]
  };

  // The entry record is also written a cycle late, from the registered cause, to keep
  // the containment decision off the queue's write path.
  reg contain_record_reg;
  reg contain_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      contain_record_reg <= 1'b0;
      contain_port_reg   <= 1'b0;
    end else begin
      contain_record_reg <= !containment_reg && enter;
      contain_port_reg   <= enter_port;
    end
  end

  assign contain_record = contain_record_reg;

  assign slow_valid = {commit_record, contain_record, discard_record, timeout_valid};
  assign slow_entry = {
    `IPN_SIDE_HOST,
    record(1'b0, live_epoch, `IPN_ERR_NONE, `IPN_REASON_NONE, {HeaderWidth{1'b0}}),
    contain_port_reg,
    record(1'b0, 1'b0, contain_cause_reg, `IPN_REASON_ONEWAY_OR_CONTAINED, {HeaderWidth{1'b0}}),
    `IPN_SIDE_SECURE,
    record(
        1'b1, 1'b0, `IPN_ERR_NONE, `IPN_REASON_DISCARD, discard_header[HeaderWidth+:HeaderWidth]
    ),
    `IPN_SIDE_HOST,
    record(1'b1, 1'b0, `IPN_ERR_NONE, `IPN_REASON_DISCARD, discard_header[0+:HeaderWidth]),
    `IPN_SIDE_SECURE,
    record(
        1'b0,
        secure_ev_timeout_epoch,
        `IPN_ERR_CPL_TIMEOUT,
        `IPN_REASON_DISCARD,
        secure_ev_timeout_header
    ),
    `IPN_SIDE_HOST,
    record(
        1'b0,
        host_ev_timeout_epoch,
        `IPN_ERR_CPL_TIMEOUT,
        `IPN_REASON_DISCARD,
        host_ev_timeout_header
    )
  };

  ipn_event_queue #(
      .INPUTS(SlowInputs),
      .DEPTH (SlowDepth),
      .WIDTH (SlowWidth)
  ) u_slow (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slow_valid),
      .push_data (slow_entry),
      .push_taken(slow_taken),
      .pop       (slow_rec_ready),
      .head_valid(slow_rec_valid),
      .head_data (slow_head),
      .fill      (slow_fill)
  );

  assign slow_rec_header   = slow_head[0+:HeaderWidth];
  assign slow_rec_reason   = slow_head[HeaderWidth+:ReasonWidth];
  assign slow_rec_err_type = slow_head[HeaderWidth+ReasonWidth+:TypeWidth];
  assign slow_rec_epoch    = slow_head[RecordWidth-2];
  assign slow_rec_posted   = slow_head[RecordWidth-1];
  assign slow_rec_port     = slow_head[RecordWidth];

  wire unused_slow_fill = ^slow_fill;

  // Records lost for want of room, reported a cycle later
  reg [3:0] rec_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_lost_reg <= 4'd0;
    end else begin
      rec_lost_reg <= {2'd0, arrival_lost[0+:2]} + {2'd0, arrival_lost[2+:2]} +
          {1'b0, ones(slow_valid & ~slow_taken)};
    end
  end

  assign rec_lost_count = rec_lost_reg;

  // Interrupt events
  reg [7:0] irq_events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_events_reg <= 8'd0;
    end else begin
      irq_events_reg <= 8'd0;
      irq_events_reg[`IPN_IRQ_CONTAINMENT] <= !containment_reg && enter;
      irq_events_reg[`IPN_IRQ_LOG_NOT_EMPTY] <= log_written;
      irq_events_reg[`IPN_IRQ_LOG_DROPPED] <= log_drop_event;
      irq_events_reg[`IPN_IRQ_OVERFLOW_DROP] <= |overflow_drop;
      irq_events_reg[`IPN_IRQ_ERR_HOST] <= request_queued[0];
      irq_events_reg[`IPN_IRQ_ERR_SECURE] <= request_queued[1];
    end
  end

  assign irq_events = irq_events_reg;

endmodule
