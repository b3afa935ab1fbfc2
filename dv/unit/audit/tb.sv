// Unit testbench of the error unit and the audit log

`include "ipn_defs.vh"

module tb;

  localparam int LogEntries = 256;
  localparam int RequestDepth = 16;
  localparam int ArrivalDepth = 8;
  localparam int SlowDepth = 8;
  localparam int Counters = `IPN_CNT_COUNT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic host_port_rst_n = 1'b1;
  logic secure_port_rst_n = 1'b1;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string text);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_equal(input string what, input logic [255:0] got,
                              input logic [255:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // ------------------------------------------------------------------
  // Stimulus signals, index 0 host and 1 secure
  logic         ev_valid          [2];
  logic [  4:0] ev_err_type       [2];
  logic [  3:0] ev_reason         [2];
  logic         ev_posted         [2];
  logic         ev_forwarded      [2];
  logic [127:0] ev_header         [2];
  logic         ev_epoch          [2];
  logic         cpl_valid         [2];
  logic [127:0] cpl_header        [2];
  logic         cpl_malformed     [2];
  logic         rd_cpl_valid      [2];
  logic [  4:0] rd_cpl_err_type   [2];
  logic [  3:0] rd_cpl_reason     [2];
  logic [127:0] rd_cpl_header     [2];
  logic         rd_cpl_epoch      [2];
  logic         timeout_valid     [2];
  logic [127:0] timeout_header    [2];
  logic         timeout_epoch     [2];
  logic         abort_valid       [2];
  logic [127:0] abort_header      [2];
  logic         abort_epoch       [2];
  logic         bme_discard       [2];
  logic         err_ready         [2];
  logic         h2s_discard_valid = 0;
  logic [  6:0] h2s_discard_count = 0;
  logic         h2s_discard_cause_egress = 0;
  logic         s2h_discard_valid = 0;
  logic [  6:0] s2h_discard_count = 0;
  logic         s2h_discard_cause_egress = 0;
  logic [ 31:0] contain_mask = 32'h0046_0000;
  logic         contain_exit = 0;
  logic         live_epoch = 0;
  logic         log_pop = 0;
  logic [ 31:0] time_us = 0;

  wire host_logic_rst_n = rst_n & host_port_rst_n;
  wire secure_logic_rst_n = rst_n & secure_port_rst_n;

  // ------------------------------------------------------------------
  // DUT: error unit and audit log wired as in the top level
  wire m_host_err_valid, m_secure_err_valid;
  wire [4:0] m_host_err_type, m_secure_err_type;
  wire [127:0] m_host_err_header, m_secure_err_header;
  wire host_rec_valid, secure_rec_valid, slow_rec_valid, slow_rec_ready;
  wire [127:0] host_rec_header, secure_rec_header, slow_rec_header;
  wire [3:0] host_rec_reason, secure_rec_reason, slow_rec_reason;
  wire [4:0] host_rec_err_type, secure_rec_err_type, slow_rec_err_type;
  wire host_rec_epoch, secure_rec_epoch, slow_rec_epoch;
  wire host_rec_posted, secure_rec_posted, slow_rec_posted, slow_rec_port;
  wire [3:0] rec_lost_count;
  wire log_written, log_drop_event;
  wire containment;
  wire [4:0] contain_cause;
  wire [Counters*32-1:0] host_counters, secure_counters;
  wire [31:0] host_drop_count, secure_drop_count;
  wire [7:0] irq_events;
  wire [8:0] log_count;
  wire [15:0] log_dropped;
  wire [255:0] log_data;

  ipn_err_contain #(
      .READ_PATH_EN(1)
  ) u_err_contain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_rst_n              (host_logic_rst_n),
      .secure_rst_n            (secure_logic_rst_n),
      .host_ev_valid           (ev_valid[0]),
      .host_ev_err_type        (ev_err_type[0]),
      .host_ev_reason          (ev_reason[0]),
      .host_ev_posted          (ev_posted[0]),
      .host_ev_forwarded       (ev_forwarded[0]),
      .host_ev_header          (ev_header[0]),
      .host_ev_epoch           (ev_epoch[0]),
      .secure_ev_valid         (ev_valid[1]),
      .secure_ev_err_type      (ev_err_type[1]),
      .secure_ev_reason        (ev_reason[1]),
      .secure_ev_posted        (ev_posted[1]),
      .secure_ev_forwarded     (ev_forwarded[1]),
      .secure_ev_header        (ev_header[1]),
      .secure_ev_epoch         (ev_epoch[1]),
      .host_cpl_valid          (cpl_valid[0]),
      .host_cpl_header         (cpl_header[0]),
      .host_cpl_malformed      (cpl_malformed[0]),
      .secure_cpl_valid        (cpl_valid[1]),
      .secure_cpl_header       (cpl_header[1]),
      .secure_cpl_malformed    (cpl_malformed[1]),
      .host_ev_cpl_valid       (rd_cpl_valid[0]),
      .host_ev_cpl_err_type    (rd_cpl_err_type[0]),
      .host_ev_cpl_reason      (rd_cpl_reason[0]),
      .host_ev_cpl_header      (rd_cpl_header[0]),
      .host_ev_cpl_epoch       (rd_cpl_epoch[0]),
      .host_ev_timeout_valid   (timeout_valid[0]),
      .host_ev_timeout_header  (timeout_header[0]),
      .host_ev_timeout_epoch   (timeout_epoch[0]),
      .host_ev_abort_valid     (abort_valid[0]),
      .host_ev_abort_header    (abort_header[0]),
      .host_ev_abort_epoch     (abort_epoch[0]),
      .secure_ev_cpl_valid     (rd_cpl_valid[1]),
      .secure_ev_cpl_err_type  (rd_cpl_err_type[1]),
      .secure_ev_cpl_reason    (rd_cpl_reason[1]),
      .secure_ev_cpl_header    (rd_cpl_header[1]),
      .secure_ev_cpl_epoch     (rd_cpl_epoch[1]),
      .secure_ev_timeout_valid (timeout_valid[1]),
      .secure_ev_timeout_header(timeout_header[1]),
      .secure_ev_timeout_epoch (timeout_epoch[1]),
      .secure_ev_abort_valid   (abort_valid[1]),
      .secure_ev_abort_header  (abort_header[1]),
      .secure_ev_abort_epoch   (abort_epoch[1]),
      .h2s_discard_valid       (h2s_discard_valid),
      .h2s_discard_count       (h2s_discard_count),
      .h2s_discard_cause_egress(h2s_discard_cause_egress),
      .s2h_discard_valid       (s2h_discard_valid),
      .s2h_discard_count       (s2h_discard_count),
      .s2h_discard_cause_egress(s2h_discard_cause_egress),
      .host_bme_discard        (bme_discard[0]),
      .secure_bme_discard      (bme_discard[1]),
      .live_epoch              (live_epoch),
      .contain_mask            (contain_mask),
      .contain_exit            (contain_exit),
      .host_counter_clear      ('0),
      .secure_counter_clear    ('0),
      .m_host_err_valid        (m_host_err_valid),
      .m_host_err_ready        (err_ready[0]),
      .m_host_err_type         (m_host_err_type),
      .m_host_err_header       (m_host_err_header),
      .m_secure_err_valid      (m_secure_err_valid),
      .m_secure_err_ready      (err_ready[1]),
      .m_secure_err_type       (m_secure_err_type),
      .m_secure_err_header     (m_secure_err_header),
      .host_rec_valid          (host_rec_valid),
      .host_rec_header         (host_rec_header),
      .host_rec_reason         (host_rec_reason),
      .host_rec_err_type       (host_rec_err_type),
      .host_rec_epoch          (host_rec_epoch),
      .host_rec_posted         (host_rec_posted),
      .secure_rec_valid        (secure_rec_valid),
      .secure_rec_header       (secure_rec_header),
      .secure_rec_reason       (secure_rec_reason),
      .secure_rec_err_type     (secure_rec_err_type),
      .secure_rec_epoch        (secure_rec_epoch),
      .secure_rec_posted       (secure_rec_posted),
      .slow_rec_valid          (slow_rec_valid),
      .slow_rec_ready          (slow_rec_ready),
      .slow_rec_header         (slow_rec_header),
      .slow_rec_reason         (slow_rec_reason),
      .slow_rec_err_type       (slow_rec_err_type),
      .slow_rec_port           (slow_rec_port),
      .slow_rec_epoch          (slow_rec_epoch),
      .slow_rec_posted         (slow_rec_posted),
      .rec_lost_count          (rec_lost_count),
      .log_written             (log_written),
      .log_drop_event          (log_drop_event),
      .containment             (containment),
      .contain_cause           (contain_cause),
      .host_counters           (host_counters),
      .secure_counters         (secure_counters),
      .host_drop_count         (host_drop_count),
      .secure_drop_count       (secure_drop_count),
      .irq_events              (irq_events)
  );

  // The same unit without the read path, where every good completion is unexpected and
  // no read path event comes. Only its arrival records are compared.
  wire no_read_host_rec_valid, no_read_secure_rec_valid;
  wire [127:0] no_read_host_rec_header, no_read_secure_rec_header;
  wire [3:0] no_read_host_rec_reason, no_read_secure_rec_reason;
  wire [4:0] no_read_host_rec_err_type, no_read_secure_rec_err_type;
  wire no_read_host_rec_epoch, no_read_secure_rec_epoch;
  wire no_read_host_rec_posted, no_read_secure_rec_posted;
  wire [3:0] no_read_rec_lost_count;

  ipn_err_contain #(
      .READ_PATH_EN(0)
  ) u_no_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_rst_n              (host_logic_rst_n),
      .secure_rst_n            (secure_logic_rst_n),
      .host_ev_valid           (ev_valid[0]),
      .host_ev_err_type        (ev_err_type[0]),
      .host_ev_reason          (ev_reason[0]),
      .host_ev_posted          (ev_posted[0]),
      .host_ev_forwarded       (ev_forwarded[0]),
      .host_ev_header          (ev_header[0]),
      .host_ev_epoch           (ev_epoch[0]),
      .secure_ev_valid         (ev_valid[1]),
      .secure_ev_err_type      (ev_err_type[1]),
      .secure_ev_reason        (ev_reason[1]),
      .secure_ev_posted        (ev_posted[1]),
      .secure_ev_forwarded     (ev_forwarded[1]),
      .secure_ev_header        (ev_header[1]),
      .secure_ev_epoch         (ev_epoch[1]),
      .host_cpl_valid          (cpl_valid[0]),
      .host_cpl_header         (cpl_header[0]),
      .host_cpl_malformed      (cpl_malformed[0]),
      .secure_cpl_valid        (cpl_valid[1]),
      .secure_cpl_header       (cpl_header[1]),
      .secure_cpl_malformed    (cpl_malformed[1]),
      .host_ev_cpl_valid       (1'b0),
      .host_ev_cpl_err_type    (5'd0),
      .host_ev_cpl_reason      (4'd0),
      .host_ev_cpl_header      (128'd0),
      .host_ev_cpl_epoch       (1'b0),
      .host_ev_timeout_valid   (1'b0),
      .host_ev_timeout_header  (128'd0),
      .host_ev_timeout_epoch   (1'b0),
      .host_ev_abort_valid     (1'b0),
      .host_ev_abort_header    (128'd0),
      .host_ev_abort_epoch     (1'b0),
      .secure_ev_cpl_valid     (1'b0),
      .secure_ev_cpl_err_type  (5'd0),
      .secure_ev_cpl_reason    (4'd0),
      .secure_ev_cpl_header    (128'd0),
      .secure_ev_cpl_epoch     (1'b0),
      .secure_ev_timeout_valid (1'b0),
      .secure_ev_timeout_header(128'd0),
      .secure_ev_timeout_epoch (1'b0),
      .secure_ev_abort_valid   (1'b0),
      .secure_ev_abort_header  (128'd0),
      .secure_ev_abort_epoch   (1'b0),
      .h2s_discard_valid       (h2s_discard_valid),
      .h2s_discard_count       (h2s_discard_count),
      .h2s_discard_cause_egress(h2s_discard_cause_egress),
      .s2h_discard_valid       (s2h_discard_valid),
      .s2h_discard_count       (s2h_discard_count),
      .s2h_discard_cause_egress(s2h_discard_cause_egress),
      .host_bme_discard        (bme_discard[0]),
      .secure_bme_discard      (bme_discard[1]),
      .live_epoch              (live_epoch),
      .contain_mask            (contain_mask),
      .contain_exit            (contain_exit),
      .host_counter_clear      ('0),
      .secure_counter_clear    ('0),
      .m_host_err_valid        (),
      .m_host_err_ready        (err_ready[0]),
      .m_host_err_type         (),
      .m_host_err_header       (),
      .m_secure_err_valid      (),
      .m_secure_err_ready      (err_ready[1]),
      .m_secure_err_type       (),
      .m_secure_err_header     (),
      .host_rec_valid          (no_read_host_rec_valid),
      .host_rec_header         (no_read_host_rec_header),
      .host_rec_reason         (no_read_host_rec_reason),
      .host_rec_err_type       (no_read_host_rec_err_type),
      .host_rec_epoch          (no_read_host_rec_epoch),
      .host_rec_posted         (no_read_host_rec_posted),
      .secure_rec_valid        (no_read_secure_rec_valid),
      .secure_rec_header       (no_read_secure_rec_header),
      .secure_rec_reason       (no_read_secure_rec_reason),
      .secure_rec_err_type     (no_read_secure_rec_err_type),
      .secure_rec_epoch        (no_read_secure_rec_epoch),
      .secure_rec_posted       (no_read_secure_rec_posted),
      .slow_rec_valid          (),
      .slow_rec_ready          (1'b1),
      .slow_rec_header         (),
      .slow_rec_reason         (),
      .slow_rec_err_type       (),
      .slow_rec_port           (),
      .slow_rec_epoch          (),
      .slow_rec_posted         (),
      .rec_lost_count          (no_read_rec_lost_count),
      .log_written             (1'b0),
      .log_drop_event          (1'b0),
      .containment             (),
      .contain_cause           (),
      .host_counters           (),
      .secure_counters         (),
      .host_drop_count         (),
      .secure_drop_count       (),
      .irq_events              ()
  );

  ipn_audit_log u_audit_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_rec_valid     (host_rec_valid),
      .host_rec_header    (host_rec_header),
      .host_rec_reason    (host_rec_reason),
      .host_rec_err_type  (host_rec_err_type),
      .host_rec_epoch     (host_rec_epoch),
      .host_rec_posted    (host_rec_posted),
      .secure_rec_valid   (secure_rec_valid),
      .secure_rec_header  (secure_rec_header),
      .secure_rec_reason  (secure_rec_reason),
      .secure_rec_err_type(secure_rec_err_type),
      .secure_rec_epoch   (secure_rec_epoch),
      .secure_rec_posted  (secure_rec_posted),
      .slow_rec_valid     (slow_rec_valid),
      .slow_rec_ready     (slow_rec_ready),
      .slow_rec_header    (slow_rec_header),
      .slow_rec_reason    (slow_rec_reason),
      .slow_rec_err_type  (slow_rec_err_type),
      .slow_rec_port      (slow_rec_port),
      .slow_rec_epoch     (slow_rec_epoch),
      .slow_rec_posted    (slow_rec_posted),
      .rec_lost_count     (rec_lost_count),
      .time_us            (time_us),
      .log_count          (log_count),
      .log_dropped        (log_dropped),
      .log_data           (log_data),
      .log_pop            (log_pop),
      .log_written        (log_written),
      .log_drop_event     (log_drop_event)
  );

  // ------------------------------------------------------------------
  // Reference model, written from the interface specification: error requests, counter
  // table, containment, audit log words and the queue rules of the error unit.
  typedef struct {
    logic [127:0] header;
    logic [3:0]   reason;
    logic [4:0]   err_type;
    bit           port;
    bit           epoch;
    bit           posted;
  } record_t;

  typedef struct {
    logic [4:0]   err_type;
    logic [127:0] header;
  } request_t;

  request_t requests_model[2][$];
  record_t arrivals_model[2][$];
  record_t slow_model[$];
  logic [255:0] log_model[$];
  int dropped_model = 0;
  int lost_pending = 0;
  logic [31:0] counters_model[2][Counters];
  logic [31:0] drop_count_model[2];
  bit contained_model = 0;
  bit contain_pending = 0;
  logic [7:0] discard_pending[2];
  record_t contain_record;
  bit epoch_model = 0;
  logic [4:0] cause_model = 0;
  logic [7:0] irq_model = 0;

  // Coverage of the cases the tests must reach
  int cover_full = 0;
  int cover_drop = 0;
  int cover_two_stored = 0;
  int cover_two_for_one = 0;
  int cover_pop_empty = 0;
  int cover_pop_with_two = 0;
  int cover_slow_waits = 0;
  int cover_request_full = 0;
  int cover_lost = 0;
  int cover_three_arrivals = 0;
  int cover_first_after_reset = 0;
  int cover_commit = 0;
  int cover_type_port[2][32];

  function automatic logic [255:0] log_image(input record_t r, input logic [31:0] stamp);
    logic [255:0] image = '0;
    image[127:0] = r.header;
    image[128+:4] = r.reason;
    image[132+:5] = r.err_type;
    image[137] = r.port;
    image[138] = r.epoch;
    image[139] = r.posted;
    image[160+:32] = stamp;
    return image;
  endfunction

  function automatic int counter_of_type(input logic [4:0] err_type);
    case (err_type)
      `IPN_ERR_UNSUPPORTED: return `IPN_CNT_UR;
      `IPN_ERR_COMPLETER_ABORT: return `IPN_CNT_CA;
      `IPN_ERR_MALFORMED: return `IPN_CNT_MALFORMED;
      `IPN_ERR_POISONED: return `IPN_CNT_POISONED;
      `IPN_ERR_UNEXPECTED_CPL: return `IPN_CNT_UNEXPECTED_CPL;
      `IPN_ERR_CPL_TIMEOUT: return `IPN_CNT_CPL_TIMEOUT;
      `IPN_ERR_RECEIVER_OVERFLOW: return `IPN_CNT_OVERFLOW;
      default: return -1;
    endcase
  endfunction

  function automatic bit is_dropped_posted(input logic [3:0] reason);
    return reason inside {`IPN_REASON_ONEWAY_RECEIVER_BAR0, `IPN_REASON_DEST_UNAVAILABLE,
                          `IPN_REASON_ONEWAY_OR_CONTAINED, `IPN_REASON_POLICY,
                          `IPN_REASON_SECURE_RANGE};
  endfunction

  function automatic bit contains_type(input logic [4:0] err_type);
    logic [31:0] mask = contain_mask | (32'd1 << `IPN_ERR_RECEIVER_OVERFLOW);
    return (err_type != 0) && mask[err_type];
  endfunction

  // One clock edge of the model, from the inputs and the model state before the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        requests_model[p].delete();
        arrivals_model[p].delete();
        for (int i = 0; i < Counters; i++) counters_model[p][i] = 0;
        drop_count_model[p] = 0;
      end
      slow_model.delete();
      log_model.delete();
      dropped_model = 0;
      lost_pending = 0;
      contained_model = 0;
      contain_pending = 0;
      discard_pending[0] = 0;
      discard_pending[1] = 0;
      epoch_model = 0;
      cause_model = 0;
      irq_model = 0;
    end else begin
      model_edge();
    end
  end

  task automatic model_edge();
    record_t offered[$];
    record_t arrivals_new[2][$];
    record_t slow_new[$];
    request_t requests_new[2][$];
    bit host_head, secure_head, slow_take;
    int space, stored, lost_now;
    bit any_request[2];
    logic [4:0] enter_type;
    bit enter_port;
    bit enter = 0;
    logic [7:0] discard_count[2];
    logic [7:0] irq_next = 0;

    // Audit log: one record of each port's merge queue, the slow one when a slot is free
    host_head = arrivals_model[0].size() != 0;
    secure_head = arrivals_model[1].size() != 0;
    slow_take = slow_model.size() != 0 && !(host_head && secure_head);
    if (host_head) offered.push_back(arrivals_model[0][0]);
    if (secure_head) offered.push_back(arrivals_model[1][0]);
    if (slow_take) offered.push_back(slow_model[0]);
    if (slow_model.size() != 0 && !slow_take) cover_slow_waits++;
    space = LogEntries - log_model.size();
    stored = 0;
    foreach (offered[i]) begin
      if (stored < space) begin
        log_model.push_back(log_image(offered[i], time_us));
        stored++;
      end else begin
        dropped_model++;
        cover_drop++;
      end
    end
    dropped_model += lost_pending;
    if (dropped_model > 16'hFFFF) dropped_model = 16'hFFFF;
    if (stored == 2) cover_two_stored++;
    if (offered.size() == 2 && space == 1) cover_two_for_one++;
    if (log_model.size() == LogEntries) cover_full++;
    irq_next[`IPN_IRQ_LOG_NOT_EMPTY] = stored != 0;
    irq_next[`IPN_IRQ_LOG_DROPPED] = (stored != offered.size()) || (lost_pending != 0);
    if (log_pop) begin
      if (space == LogEntries) cover_pop_empty++;
      else begin
        if (stored == 2) cover_pop_with_two++;
        void'(log_model.pop_front());
      end
    end

    // Arrival records and error requests of each port, in the order of the sources
    lost_now = 0;
    for (int p = 0; p < 2; p++) begin
      bit record_error = cpl_malformed[p];
      if (ev_valid[p] && ev_reason[p] != 0)
        arrivals_new[p].push_back('{ev_header[p], ev_reason[p], ev_err_type[p], p[0],
                                    ev_epoch[p], ev_posted[p]});
      if (cpl_valid[p] && record_error)
        arrivals_new[p].push_back('{cpl_header[p], `IPN_REASON_MALFORMED, `IPN_ERR_MALFORMED,
                                    p[0], 1'b0, 1'b0});
      if (rd_cpl_valid[p])
        arrivals_new[p].push_back('{rd_cpl_header[p], rd_cpl_reason[p], rd_cpl_err_type[p],
                                    p[0], rd_cpl_epoch[p], 1'b0});
      if (arrivals_new[p].size() == 3) cover_three_arrivals++;

      if (ev_valid[p] && ev_err_type[p] != 0)
        requests_new[p].push_back('{ev_err_type[p], ev_header[p]});
      if (cpl_valid[p] && record_error)
        requests_new[p].push_back('{`IPN_ERR_MALFORMED, cpl_header[p]});
      if (rd_cpl_valid[p]) requests_new[p].push_back('{rd_cpl_err_type[p], rd_cpl_header[p]});
      if (timeout_valid[p]) requests_new[p].push_back('{`IPN_ERR_CPL_TIMEOUT, timeout_header[p]});
      if (abort_valid[p]) requests_new[p].push_back('{`IPN_ERR_COMPLETER_ABORT, abort_header[p]});

      for (int i = 0; i < requests_new[p].size(); i++) begin
        if (!enter && contains_type(requests_new[p][i].err_type)) begin
          enter = 1;
          enter_type = requests_new[p][i].err_type;
          enter_port = p[0];
        end
        cover_type_port[p][requests_new[p][i].err_type]++;
      end
    end

    // Merge queues: room is judged before this edge's pop
    for (int p = 0; p < 2; p++) begin
      int room = ArrivalDepth - arrivals_model[p].size();
      if (p == 0 ? host_head : secure_head) void'(arrivals_model[p].pop_front());
      for (int i = 0; i < arrivals_new[p].size(); i++) begin
        if (i < room) arrivals_model[p].push_back(arrivals_new[p][i]);
        else lost_now++;
      end
    end

    // Slow records: timeouts, discards, containment entry
    for (int p = 0; p < 2; p++) begin
      if (timeout_valid[p])
        slow_new.push_back('{timeout_header[p], `IPN_REASON_DISCARD, `IPN_ERR_CPL_TIMEOUT, p[0],
                             timeout_epoch[p], 1'b0});
    end
    discard_count[0] = (h2s_discard_valid && !h2s_discard_cause_egress ? h2s_discard_count : 0) +
        (s2h_discard_valid && s2h_discard_cause_egress ? s2h_discard_count : 0);
    discard_count[1] = (h2s_discard_valid && h2s_discard_cause_egress ? h2s_discard_count : 0) +
        (s2h_discard_valid && !s2h_discard_cause_egress ? s2h_discard_count : 0);
    // Discards are recorded one edge after they happen
    for (int p = 0; p < 2; p++) begin
      if (discard_pending[p] != 0)
        slow_new.push_back('{{120'd0, discard_pending[p]}, `IPN_REASON_DISCARD, 5'd0, p[0], 1'b0,
                             1'b1});
    end
    for (int p = 0; p < 2; p++) discard_pending[p] = discard_count[p] + bme_discard[p];
    // Containment entry is recorded one edge after it happens
    if (contain_pending) slow_new.push_back(contain_record);
    contain_pending = enter && !contained_model;
    if (contain_pending)
      contain_record = '{128'd0, `IPN_REASON_ONEWAY_OR_CONTAINED, enter_type, enter_port, 1'b0,
                         1'b0};
    if (live_epoch != epoch_model)
      slow_new.push_back('{128'd0, `IPN_REASON_NONE, 5'd0, 1'b0, live_epoch, 1'b0});
    epoch_model = live_epoch;
    begin
      int room = SlowDepth - slow_model.size();
      if (slow_take) void'(slow_model.pop_front());
      foreach (slow_new[i]) begin
        if (i < room) slow_model.push_back(slow_new[i]);
        else lost_now++;
      end
    end
    if (lost_now != 0) cover_lost++;
    lost_pending = lost_now;

    // Error request queues: room is judged before the edge's handshake
    for (int p = 0; p < 2; p++) begin
      bit logic_rst_n = (p == 0) ? host_logic_rst_n : secure_logic_rst_n;
      int room = RequestDepth - requests_model[p].size();
      bit sent = requests_model[p].size() != 0 && err_ready[p];
      any_request[p] = 0;
      if (!logic_rst_n) begin
        requests_model[p].delete();
      end else begin
        if (sent) begin
          void'(requests_model[p].pop_front());
          counters_model[p][`IPN_CNT_ERR_SENT]++;
        end
        for (int i = 0; i < requests_new[p].size(); i++) begin
          if (i < room) begin
            requests_model[p].push_back(requests_new[p][i]);
            any_request[p] = 1;
          end else cover_request_full++;
        end
      end
    end
    irq_next[`IPN_IRQ_ERR_HOST] = any_request[0];
    irq_next[`IPN_IRQ_ERR_SECURE] = any_request[1];

    // Counters, as the counter table of the register map says
    for (int p = 0; p < 2; p++) begin
      int index;
      if (ev_valid[p]) begin
        counters_model[p][`IPN_CNT_RX_TLP]++;
        if (ev_posted[p] && ev_forwarded[p]) counters_model[p][`IPN_CNT_FWD_POSTED]++;
        if (!ev_posted[p] && ev_forwarded[p]) counters_model[p][`IPN_CNT_FWD_NP]++;
        if (ev_posted[p] && is_dropped_posted(ev_reason[p]))
          counters_model[p][`IPN_CNT_DROP_POSTED]++;
        index = counter_of_type(ev_err_type[p]);
        if (index >= 0) counters_model[p][index]++;
        if (!ev_posted[p] && ev_err_type[p] == `IPN_ERR_POISONED)
          counters_model[p][`IPN_CNT_UR]++;
        if (ev_reason[p] == `IPN_REASON_OVERFLOW && ev_err_type[p] == 0) begin
          counters_model[1-p][`IPN_CNT_OVERFLOW_DROP]++;
          drop_count_model[1-p]++;
          irq_next[`IPN_IRQ_OVERFLOW_DROP] = 1;
        end
      end
      if (cpl_valid[p]) begin
        counters_model[p][`IPN_CNT_RX_TLP]++;
        if (cpl_malformed[p]) counters_model[p][`IPN_CNT_MALFORMED]++;
      end
      if (rd_cpl_valid[p]) begin
        index = counter_of_type(rd_cpl_err_type[p]);
        if (index >= 0) counters_model[p][index]++;
      end
      if (timeout_valid[p]) counters_model[p][`IPN_CNT_CPL_TIMEOUT]++;
      if (abort_valid[p]) counters_model[p][`IPN_CNT_CA]++;
      counters_model[p][`IPN_CNT_RESET_DISCARD] += discard_count[p];
      if (bme_discard[p]) counters_model[p][`IPN_CNT_BME_DISCARD]++;
    end

    // Containment
    if (!contained_model) begin
      if (enter) begin
        contained_model = 1;
        cause_model = enter_type;
        irq_next[`IPN_IRQ_CONTAINMENT] = 1;
      end
    end else if (contain_exit && !enter) begin
      contained_model = 0;
    end
    irq_model = irq_next;
  endtask

  // Comparison after every edge, once the design has settled. Counters and DROP_COUNT
  // follow the model one edge later.
  logic [31:0] counters_previous[2][Counters];
  logic [31:0] drop_count_previous[2];
  always @(posedge clk) begin
    #2;
    if (rst_n) compare();
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < Counters; i++) counters_previous[p][i] = counters_model[p][i];
      drop_count_previous[p] = drop_count_model[p];
    end
  end

  task automatic compare();
    expect_equal("log_count", log_count, log_model.size());
    expect_equal("log_dropped", log_dropped, dropped_model);
    expect_equal("log_data", log_data, log_model.size() ? log_model[0] : 256'd0);
    expect_equal("rec_lost_count", rec_lost_count, lost_pending);
    expect_equal("host_rec_valid", host_rec_valid, arrivals_model[0].size() != 0);
    expect_equal("secure_rec_valid", secure_rec_valid, arrivals_model[1].size() != 0);
    expect_equal("slow_rec_valid", slow_rec_valid, slow_model.size() != 0);
    if (slow_model.size() != 0) begin
      expect_equal("slow_rec_port", slow_rec_port, slow_model[0].port);
      expect_equal("slow_rec_header", slow_rec_header, slow_model[0].header);
      expect_equal("slow_rec_err_type", slow_rec_err_type, slow_model[0].err_type);
      expect_equal("slow_rec_reason", slow_rec_reason, slow_model[0].reason);
    end
    expect_equal("slow_rec_ready", slow_rec_ready,
                 !(arrivals_model[0].size() != 0 && arrivals_model[1].size() != 0));
    expect_equal("m_host_err_valid", m_host_err_valid, requests_model[0].size() != 0);
    expect_equal("m_secure_err_valid", m_secure_err_valid, requests_model[1].size() != 0);
    if (requests_model[0].size() != 0) begin
      expect_equal("m_host_err_type", m_host_err_type, requests_model[0][0].err_type);
      expect_equal("m_host_err_header", m_host_err_header, requests_model[0][0].header);
    end
    if (requests_model[1].size() != 0) begin
      expect_equal("m_secure_err_type", m_secure_err_type, requests_model[1][0].err_type);
      expect_equal("m_secure_err_header", m_secure_err_header, requests_model[1][0].header);
    end
    expect_equal("containment", containment, contained_model);
    expect_equal("contain_cause", contain_cause, cause_model);
    expect_equal("irq_events", irq_events, irq_model);
    expect_equal("host_drop_count", host_drop_count, drop_count_previous[0]);
    expect_equal("secure_drop_count", secure_drop_count, drop_count_previous[1]);
    for (int i = 0; i < Counters; i++) begin
      expect_equal($sformatf("host counter %0d", i), host_counters[i*32+:32],
                   counters_previous[0][i]);
      expect_equal($sformatf("secure counter %0d", i), secure_counters[i*32+:32],
                   counters_previous[1][i]);
    end
  endtask

  // Arrival records of the unit without the read path, compared in order while none is
  // lost on the way
  record_t no_read_model[2][$];
  bit no_read_lost = 0;
  int no_read_unexpected = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      no_read_model[0].delete();
      no_read_model[1].delete();
    end else begin
      bit valid[2];
      record_t seen[2];
      record_t want;
      valid[0] = no_read_host_rec_valid;
      valid[1] = no_read_secure_rec_valid;
      seen[0] = '{no_read_host_rec_header, no_read_host_rec_reason, no_read_host_rec_err_type, 1'b0,
                  no_read_host_rec_epoch, no_read_host_rec_posted};
      seen[1] = '{no_read_secure_rec_header, no_read_secure_rec_reason,
                  no_read_secure_rec_err_type, 1'b1, no_read_secure_rec_epoch,
                  no_read_secure_rec_posted};
      if (no_read_rec_lost_count != 0 && !no_read_lost) begin
        no_read_lost = 1;
        $display("records lost without the read path at cycle %0d", cycle);
      end
      for (int p = 0; p < 2; p++) begin
        if (valid[p] && !no_read_lost) begin
          if (no_read_model[p].size() == 0) fail("record without the read path not expected");
          else begin
            want = no_read_model[p].pop_front();
            expect_equal("record without the read path", {seen[p].header, seen[p].reason,
                         seen[p].err_type, seen[p].epoch, seen[p].posted},
                         {want.header, want.reason, want.err_type, want.epoch, want.posted});
            if (want.reason == `IPN_REASON_UNEXPECTED_CPL && want.err_type == 16)
              no_read_unexpected++;
          end
        end
        if (ev_valid[p] && ev_reason[p] != 0)
          no_read_model[p].push_back('{ev_header[p], ev_reason[p], ev_err_type[p], p[0],
                                      ev_epoch[p], ev_posted[p]});
        if (cpl_valid[p] && cpl_malformed[p])
          no_read_model[p].push_back('{cpl_header[p], `IPN_REASON_MALFORMED, `IPN_ERR_MALFORMED,
                                      p[0], 1'b0, 1'b0});
        else if (cpl_valid[p])
          no_read_model[p].push_back('{cpl_header[p], `IPN_REASON_UNEXPECTED_CPL,
                                      `IPN_ERR_UNEXPECTED_CPL, p[0], 1'b0, 1'b0});
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  function automatic logic [127:0] random_header();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic idle_inputs();
    for (int p = 0; p < 2; p++) begin
      ev_valid[p] = 0;
      ev_err_type[p] = 0;
      ev_reason[p] = 0;
      ev_posted[p] = 0;
      ev_forwarded[p] = 0;
      ev_header[p] = random_header();
      ev_epoch[p] = 0;
      cpl_valid[p] = 0;
      cpl_header[p] = random_header();
      cpl_malformed[p] = 0;
      rd_cpl_valid[p] = 0;
      rd_cpl_err_type[p] = 0;
      rd_cpl_reason[p] = 0;
      rd_cpl_header[p] = random_header();
      rd_cpl_epoch[p] = 0;
      timeout_valid[p] = 0;
      timeout_header[p] = random_header();
      timeout_epoch[p] = 0;
      abort_valid[p] = 0;
      abort_header[p] = random_header();
      abort_epoch[p] = 0;
      bme_discard[p] = 0;
    end
    h2s_discard_valid = 0;
    s2h_discard_valid = 0;
    contain_exit = 0;
    log_pop = 0;
  endtask

  // Translator outcome: error type and reason of one request
  task automatic random_decision(input int p);
    int pick = $urandom_range(0, 11);
    ev_posted[p] = $urandom_range(0, 1);
    ev_epoch[p] = $urandom_range(0, 1);
    ev_forwarded[p] = 0;
    case (pick)
      0: begin
        ev_err_type[p] = `IPN_ERR_MALFORMED;
        ev_reason[p] = `IPN_REASON_MALFORMED;
      end
      1: begin
        ev_err_type[p] = `IPN_ERR_POISONED;
        ev_reason[p] = `IPN_REASON_POISONED;
      end
      2: begin
        ev_err_type[p] = `IPN_ERR_UNSUPPORTED;
        ev_reason[p] = `IPN_REASON_OUTSIDE_WINDOW;
      end
      3: begin
        ev_err_type[p] = ev_posted[p] ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
        ev_reason[p] = `IPN_REASON_POLICY;
      end
      4: begin
        ev_err_type[p] = ev_posted[p] ? `IPN_ERR_NONE : `IPN_ERR_UNSUPPORTED;
        ev_reason[p] = `IPN_REASON_DEST_UNAVAILABLE;
      end
      5: begin
        ev_err_type[p] = `IPN_ERR_RECEIVER_OVERFLOW;
        ev_reason[p] = `IPN_REASON_OVERFLOW;
        ev_posted[p] = 1;
      end
      6: begin
        ev_err_type[p] = `IPN_ERR_NONE;
        ev_reason[p] = `IPN_REASON_OVERFLOW;
        ev_posted[p] = 1;
      end
      7: begin
        ev_err_type[p] = `IPN_ERR_NONE;
        ev_reason[p] = `IPN_REASON_SECURE_RANGE;
        ev_posted[p] = 1;
      end
      default: begin
        ev_err_type[p] = `IPN_ERR_NONE;
        ev_reason[p] = `IPN_REASON_NONE;
        ev_forwarded[p] = 1;
      end
    endcase
  endtask

  // A port's TLPs pass the parser, the translator or the read path with different latencies,
  // so a TLP started now is reported later. The schedule holds what each source reports in
  // each of the next cycles: 1 a translator event, 2 a completion record, 4 a read path
  // completion event, with the malformed flag of the record in bit 3.
  localparam int TranslatorLatency = 4;
  localparam int ReadLatency = 6;
  int schedule[2][16];
  int slot = 0;

  task automatic start_tlp(input int p, input int record_percent, input int read_error_percent);
    if ($urandom_range(0, 99) < 50) begin
      schedule[p][(slot+TranslatorLatency)%16] |= 1;
    end else begin
      if ($urandom_range(0, 99) < record_percent) schedule[p][slot%16] |= 2 | 8;
      else begin
        schedule[p][slot%16] |= 2;
        if ($urandom_range(0, 99) < read_error_percent) schedule[p][(slot+ReadLatency)%16] |= 4;
      end
    end
  endtask

  // Drives the sources scheduled for this cycle
  task automatic drive_scheduled(input bit every_request_logged);
    for (int p = 0; p < 2; p++) begin
      int due = schedule[p][slot%16];
      schedule[p][slot%16] = 0;
      if (due & 1) begin
        ev_valid[p] = 1;
        random_decision(p);
        if (every_request_logged && ev_reason[p] == 0) begin
          ev_reason[p] = `IPN_REASON_OUTSIDE_WINDOW;
          ev_err_type[p] = `IPN_ERR_UNSUPPORTED;
          ev_forwarded[p] = 0;
        end
      end
      if (due & 2) begin
        cpl_valid[p] = 1;
        cpl_malformed[p] = (due & 8) != 0;
      end
      if (due & 4) begin
        rd_cpl_valid[p] = 1;
        rd_cpl_epoch[p] = $urandom_range(0, 1);
        if ($urandom_range(0, 1)) begin
          rd_cpl_err_type[p] = `IPN_ERR_UNEXPECTED_CPL;
          rd_cpl_reason[p] = `IPN_REASON_UNEXPECTED_CPL;
        end else begin
          rd_cpl_err_type[p] = `IPN_ERR_POISONED;
          rd_cpl_reason[p] = `IPN_REASON_POISONED;
        end
      end
    end
    slot++;
  endtask

  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  // Microsecond time as the register block would count it, faster for the test
  always @(posedge clk) if (cycle % 3 == 0) time_us <= time_us + 1;

  task automatic wait_drained();
    for (int i = 0; i < 40; i++) begin
      step();
      err_ready[0] = 1;
      err_ready[1] = 1;
    end
  endtask

  task automatic pop_all();
    while (log_model.size() != 0) begin
      step();
      log_pop = 1;
    end
    step();
    log_pop = 1;
    step();
  endtask

  // ------------------------------------------------------------------
  // Tests

  // Both arrival streams produce a record in every cycle for longer than the log holds.
  // Timeouts wait meanwhile, and no record is lost on the way.
  task automatic test_fill();
    for (int i = 0; i < 600; i++) begin
      step();
      err_ready[0] = 1;
      err_ready[1] = 1;
      if (i < 500) begin
        start_tlp(0, 100, 100);
        start_tlp(1, 100, 100);
      end
      drive_scheduled(1);
      if (i % 50 == 7) begin
        timeout_valid[i%2] = 1;
        timeout_epoch[i%2] = 1;
      end
      if (i == 300) begin
        h2s_discard_valid = 1;
        h2s_discard_count = 7'd64;
      end
    end
    expect_equal("log full after the burst", log_model.size(), LogEntries);
    pop_all();
    // Reading while writing, with a pop in every cycle
    for (int i = 0; i < 400; i++) begin
      step();
      err_ready[0] = $urandom_range(0, 1);
      err_ready[1] = $urandom_range(0, 1);
      start_tlp(0, 30, 60);
      start_tlp(1, 30, 60);
      drive_scheduled(0);
      log_pop = $urandom_range(0, 99) < 80;
    end
    pop_all();
    wait_drained();
  endtask

  // The log is filled from one port to one slot short, one record at a time, and then both
  // ports offer a record in the same cycle, so only the first of the two fits
  task automatic test_fill_odd();
    for (int round = 0; round < 3; round++) begin
      pop_all();
      for (int guard = 0; log_model.size() < LogEntries - 1 && guard < 2 * LogEntries; guard++) begin
        step();
        err_ready[0] = 1;
        err_ready[1] = 1;
        ev_valid[0] = 1;
        ev_err_type[0] = `IPN_ERR_UNSUPPORTED;
        ev_reason[0] = `IPN_REASON_OUTSIDE_WINDOW;
        wait_drained();
      end
      expect_equal("log one short of full", log_model.size(), LogEntries - 1);
      step();
      err_ready[0] = 1;
      err_ready[1] = 1;
      for (int p = 0; p < 2; p++) begin
        ev_valid[p] = 1;
        ev_err_type[p] = `IPN_ERR_UNSUPPORTED;
        ev_reason[p] = `IPN_REASON_OUTSIDE_WINDOW;
      end
      wait_drained();
      expect_equal("log full after the pair", log_model.size(), LogEntries);
    end
    pop_all();
    wait_drained();
  endtask

  // Random events of every kind, with random pops, exits and ready
  task automatic test_random();
    contain_mask = 32'h0000_0000;
    for (int i = 0; i < 4000; i++) begin
      step();
      err_ready[0] = $urandom_range(0, 3) != 0;
      err_ready[1] = $urandom_range(0, 3) != 0;
      if (i % 1000 > 700) begin
        err_ready[0] = 0;
        err_ready[1] = 0;
      end
      if ($urandom_range(0, 99) < 70) start_tlp(0, 20, 50);
      if ($urandom_range(0, 99) < 70) start_tlp(1, 20, 50);
      drive_scheduled(0);
      for (int p = 0; p < 2; p++) begin
        timeout_valid[p] = $urandom_range(0, 99) < 4;
        timeout_epoch[p] = $urandom_range(0, 1);
        abort_valid[p] = $urandom_range(0, 99) < 5;
        bme_discard[p] = $urandom_range(0, 99) < 2;
      end
      h2s_discard_valid = $urandom_range(0, 99) < 2;
      h2s_discard_count = $urandom_range(1, 64);
      h2s_discard_cause_egress = $urandom_range(0, 1);
      s2h_discard_valid = $urandom_range(0, 99) < 2;
      s2h_discard_count = $urandom_range(1, 64);
      s2h_discard_cause_egress = $urandom_range(0, 1);
      log_pop = $urandom_range(0, 99) < 45;
      contain_exit = $urandom_range(0, 99) < 3;
      if ($urandom_range(0, 99) < 2) begin
        live_epoch = !live_epoch;
        cover_commit++;
      end
      if (i % 500 == 0) contain_mask = {$urandom} & 32'h0055_F000;
    end
    contain_mask = 32'h0046_0000;
    pop_all();
    wait_drained();
  endtask

  // Every event type from each port alone: its request, counter and record
  task automatic test_each_event();
    contain_mask = 32'h0000_0000;
    for (int p = 0; p < 2; p++) begin
      for (int kind = 0; kind < 6; kind++) begin
        step();
        err_ready[0] = 1;
        err_ready[1] = 1;
        case (kind)
          0: begin
            ev_valid[p] = 1;
            ev_err_type[p] = `IPN_ERR_UNSUPPORTED;
            ev_reason[p] = `IPN_REASON_OUTSIDE_WINDOW;
          end
          1: begin
            cpl_valid[p] = 1;
            cpl_malformed[p] = 1;
          end
          2: begin
            rd_cpl_valid[p] = 1;
            rd_cpl_err_type[p] = `IPN_ERR_UNEXPECTED_CPL;
            rd_cpl_reason[p] = `IPN_REASON_UNEXPECTED_CPL;
          end
          3: begin
            rd_cpl_valid[p] = 1;
            rd_cpl_err_type[p] = `IPN_ERR_POISONED;
            rd_cpl_reason[p] = `IPN_REASON_POISONED;
            rd_cpl_epoch[p] = 1;
          end
          4: begin
            timeout_valid[p] = 1;
            timeout_epoch[p] = 1;
          end
          default: abort_valid[p] = 1;
        endcase
        for (int i = 0; i < 8; i++) step();
        expect_equal("one request per event", requests_model[p].size(), 0);
      end
    end
    // Everything in one cycle on both ports, then the error queues full
    for (int round = 0; round < 6; round++) begin
      step();
      err_ready[0] = 0;
      err_ready[1] = 0;
      for (int p = 0; p < 2; p++) begin
        ev_valid[p] = 1;
        ev_err_type[p] = `IPN_ERR_COMPLETER_ABORT;
        ev_reason[p] = `IPN_REASON_POLICY;
        cpl_valid[p] = 1;
        cpl_malformed[p] = 1;
        rd_cpl_valid[p] = 1;
        rd_cpl_err_type[p] = `IPN_ERR_POISONED;
        rd_cpl_reason[p] = `IPN_REASON_POISONED;
        timeout_valid[p] = 1;
        abort_valid[p] = 1;
      end
    end
    step();
    expect_equal("host queue full", requests_model[0].size(), RequestDepth);
    wait_drained();
    pop_all();
    contain_mask = 32'h0046_0000;
  endtask

  // Port reset while records are written, then an event, a pop and a request in the first
  // cycle after it ends
  task automatic test_port_reset();
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 60; i++) begin
        step();
        err_ready[0] = i > 40;
        err_ready[1] = i > 40;
        start_tlp(0, 40, 60);
        start_tlp(1, 40, 60);
        drive_scheduled(1);
        log_pop = $urandom_range(0, 1);
        if (i == 20) begin
          if (p == 0) host_port_rst_n = 0;
          else secure_port_rst_n = 0;
          h2s_discard_valid = 1;
          h2s_discard_count = 7'd12;
          h2s_discard_cause_egress = p[0];
        end
        if (i == 25) begin
          if (p == 0) host_port_rst_n = 1;
          else secure_port_rst_n = 1;
          cover_first_after_reset++;
          ev_valid[p] = 1;
          ev_err_type[p] = `IPN_ERR_UNSUPPORTED;
          ev_reason[p] = `IPN_REASON_OUTSIDE_WINDOW;
          timeout_valid[p] = 1;
          log_pop = 1;
        end
      end
      pop_all();
      wait_drained();
    end
  endtask

  // Merge and slow queues overrun by bursts beyond any real source, so the loss count
  // reaches the log's drop count
  task automatic test_overrun();
    for (int i = 0; i < 40; i++) begin
      step();
      for (int p = 0; p < 2; p++) begin
        ev_valid[p] = 1;
        ev_err_type[p] = `IPN_ERR_UNSUPPORTED;
        ev_reason[p] = `IPN_REASON_OUTSIDE_WINDOW;
        cpl_valid[p] = 1;
        cpl_malformed[p] = 1;
        rd_cpl_valid[p] = 1;
        rd_cpl_err_type[p] = `IPN_ERR_UNEXPECTED_CPL;
        rd_cpl_reason[p] = `IPN_REASON_UNEXPECTED_CPL;
        timeout_valid[p] = 1;
        bme_discard[p] = 1;
      end
      err_ready[0] = 1;
      err_ready[1] = 1;
    end
    wait_drained();
    pop_all();
  endtask

  // Drop counter saturation
  task automatic test_saturation();
    for (int i = 0; i < 33200; i++) begin
      step();
      err_ready[0] = 1;
      err_ready[1] = 1;
      ev_valid[0] = 1;
      ev_reason[0] = `IPN_REASON_SECURE_RANGE;
      ev_posted[0] = 1;
      ev_valid[1] = 1;
      ev_reason[1] = `IPN_REASON_SECURE_RANGE;
      ev_posted[1] = 1;
    end
    wait_drained();
    expect_equal("dropped saturates", log_dropped, 16'hFFFF);
    pop_all();
  endtask

  string test_name;
  int request_types[6] = '{12, 14, 15, 16, 18, 20};

  initial begin
    for (int p = 0; p < 2; p++) begin
      err_ready[p] = 1;
      for (int i = 0; i < 16; i++) schedule[p][i] = 0;
      for (int t = 0; t < 32; t++) cover_type_port[p][t] = 0;
    end
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    repeat (4) @(negedge clk);
    rst_n = 1;

    if (test_name == "fill" || test_name == "all") test_fill();
    if (test_name == "each" || test_name == "all") test_each_event();
    if (test_name == "reset" || test_name == "all") test_port_reset();
    if (test_name == "random" || test_name == "all") test_random();
    if (test_name == "overrun" || test_name == "all") test_overrun();
    if (test_name == "saturate" || test_name == "all") test_saturation();
    if (test_name == "fill_odd" || test_name == "all") test_fill_odd();

    // Cases each test must have reached
    if (test_name == "fill" || test_name == "all") begin
      if (cover_full == 0) fail("log never full");
      if (cover_drop == 0) fail("no record dropped");
      if (cover_two_stored == 0) fail("never two records in a cycle");
      if (cover_pop_empty == 0) fail("no pop of an empty log");
      if (cover_pop_with_two == 0) fail("no pop racing two writes");
      if (cover_slow_waits == 0) fail("slow record never waited");
    end
    if (test_name == "each" || test_name == "all") begin
      if (cover_request_full == 0) fail("error queue never full");
      if (cover_three_arrivals == 0) fail("never three arrivals in a cycle");
      for (int p = 0; p < 2; p++)
        foreach (request_types[k])
          if (cover_type_port[p][request_types[k]] == 0)
            fail($sformatf("no request of type %0d on port %0d", request_types[k], p));
    end
    if (test_name == "reset" || test_name == "all") begin
      if (cover_first_after_reset == 0) fail("no access after a port reset");
    end
    if (test_name == "random" || test_name == "all") begin
      if (cover_commit == 0) fail("no commit");
      if (no_read_unexpected == 0) fail("no unexpected completion without the read path");
    end
    if (test_name == "overrun" || test_name == "all") begin
      if (cover_lost == 0) fail("no record lost on the way");
    end
    if (test_name == "fill_odd" || test_name == "all") begin
      if (cover_two_for_one == 0) fail("never two records for the last slot");
    end

    if (errors == 0 && checks > 1000) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    #20_000_000;
    $display("TEST FAILED (time-out at cycle %0d)", cycle);
    $finish;
  end

endmodule
