// Assertions for ipn_err_contain

`include "ipn_defs.vh"

module ipn_err_contain_checker (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 host_rst_n,
    input logic                                 secure_rst_n,
    input logic                                 host_ev_valid,
    input logic                                 secure_ev_valid,
    input logic                                 host_cpl_valid,
    input logic                                 secure_cpl_valid,
    input logic [`IPN_ERR_TYPE_W-1:0]           host_ev_err_type,
    input logic [`IPN_ERR_TYPE_W-1:0]           secure_ev_err_type,
    input logic                                 host_ev_cpl_valid,
    input logic                                 secure_ev_cpl_valid,
    input logic                                 host_ev_timeout_valid,
    input logic                                 secure_ev_timeout_valid,
    input logic                                 host_ev_abort_valid,
    input logic                                 secure_ev_abort_valid,
    input logic                                 contain_exit,
    input logic [`IPN_CNT_COUNT-1:0]            host_counter_clear,
    input logic [`IPN_CNT_COUNT-1:0]            secure_counter_clear,
    input logic                                 m_host_err_valid,
    input logic                                 m_host_err_ready,
    input logic [`IPN_ERR_TYPE_W-1:0]           m_host_err_type,
    input logic [`IPN_HDR_W-1:0]                m_host_err_header,
    input logic                                 m_secure_err_valid,
    input logic                                 m_secure_err_ready,
    input logic [`IPN_ERR_TYPE_W-1:0]           m_secure_err_type,
    input logic [`IPN_HDR_W-1:0]                m_secure_err_header,
    input logic                                 containment,
    input logic [`IPN_ERR_TYPE_W-1:0]           contain_cause,
    input logic [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] host_counters,
    input logic [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] secure_counters,
    input logic [7:0]                           irq_events,
    input logic                                 slow_rec_valid,
    input logic                                 slow_rec_ready,
    input logic [`IPN_HDR_W-1:0]                slow_rec_header,
    input logic [`IPN_REASON_W-1:0]             slow_rec_reason,
    input logic                                 slow_rec_port,
    input logic [2*5-1:0]                       fill,
    input logic [4:0]                           host_sources,
    input logic [4:0]                           secure_sources,
    input logic [2*4-1:0]                       arrival_fill,
    input logic [3:0]                           slow_fill
);

  localparam integer ErrSentLsb = `IPN_CNT_ERR_SENT * `IPN_CNT_W;
  localparam integer RxTlpLsb = `IPN_CNT_RX_TLP * `IPN_CNT_W;
  localparam integer TimeoutLsb = `IPN_CNT_CPL_TIMEOUT * `IPN_CNT_W;

  wire [31:0] host_err_sent = host_counters[ErrSentLsb+:32];
  wire [31:0] secure_err_sent = secure_counters[ErrSentLsb+:32];
  wire [31:0] host_rx_tlp = host_counters[RxTlpLsb+:32];
  wire [31:0] secure_rx_tlp = secure_counters[RxTlpLsb+:32];
  wire [31:0] host_timeouts = host_counters[TimeoutLsb+:32];
  wire [31:0] secure_timeouts = secure_counters[TimeoutLsb+:32];
  wire [1:0] host_timeout_events = 2'(host_ev_timeout_valid) +
      2'(host_ev_valid && host_ev_err_type == `IPN_ERR_CPL_TIMEOUT);
  wire [1:0] secure_timeout_events = 2'(secure_ev_timeout_valid) +
      2'(secure_ev_valid && secure_ev_err_type == `IPN_ERR_CPL_TIMEOUT);
  wire any_event = host_ev_valid || secure_ev_valid || host_cpl_valid || secure_cpl_valid ||
      host_ev_cpl_valid || secure_ev_cpl_valid || host_ev_timeout_valid ||
      secure_ev_timeout_valid || host_ev_abort_valid || secure_ev_abort_valid;
  wire host_handshake = m_host_err_valid && m_host_err_ready;
  wire secure_handshake = m_secure_err_valid && m_secure_err_ready;

  logic past_valid;
  logic past_valid2;
  always_ff @(posedge clk) past_valid <= rst_n;
  always_ff @(posedge clk) past_valid2 <= rst_n && past_valid;

  // Error request handshake
  a_host_quiet_in_reset :
  assert property (@(posedge clk) !host_rst_n |-> !m_host_err_valid);
  a_secure_quiet_in_reset :
  assert property (@(posedge clk) !secure_rst_n |-> !m_secure_err_valid);
  a_host_hold :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      $past(host_rst_n) && m_host_err_valid && !m_host_err_ready |=> !host_rst_n ||
      (m_host_err_valid && $stable(m_host_err_type) && $stable(m_host_err_header)));
  a_secure_hold :
  assert property (@(posedge clk) disable iff (!secure_rst_n)
      $past(secure_rst_n) && m_secure_err_valid && !m_secure_err_ready |=> !secure_rst_n ||
      (m_secure_err_valid && $stable(m_secure_err_type) && $stable(m_secure_err_header)));
  a_host_type_known :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      m_host_err_valid |-> m_host_err_type != `IPN_ERR_NONE);
  a_secure_type_known :
  assert property (@(posedge clk) disable iff (!secure_rst_n)
      m_secure_err_valid |-> m_secure_err_type != `IPN_ERR_NONE);

  // Every request is queued while there is room, several in one cycle included
  function automatic logic [4:0] expected_fill(input logic [4:0] fill_before,
                                               input logic [4:0] sources, input logic sent);
    int wanted = $countones(sources);
    int room = 16 - fill_before;
    return 5'(fill_before + ((wanted < room) ? wanted : room) - sent);
  endfunction

  a_host_fill_step :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      past_valid && $past(host_rst_n) |->
      fill[0+:5] == expected_fill($past(fill[0+:5]), $past(host_sources), $past(host_handshake)));
  a_secure_fill_step :
  assert property (@(posedge clk) disable iff (!secure_rst_n)
      past_valid && $past(secure_rst_n) |->
      fill[5+:5] == expected_fill($past(fill[5+:5]), $past(secure_sources),
                                  $past(secure_handshake)));

  // FIFO bounds
  a_host_fill :
  assert property (@(posedge clk) disable iff (!host_rst_n) fill[0+:5] <= 5'd16);
  a_secure_fill :
  assert property (@(posedge clk) disable iff (!secure_rst_n) fill[5+:5] <= 5'd16);
  a_host_valid_fill :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      m_host_err_valid == (fill[0+:5] != 5'd0));
  a_secure_valid_fill :
  assert property (@(posedge clk) disable iff (!secure_rst_n)
      m_secure_err_valid == (fill[5+:5] != 5'd0));

  // Counters that follow one handshake or record each, two cycles later
  a_host_err_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && !$past(host_counter_clear[`IPN_CNT_ERR_SENT]) |->
      host_err_sent == $past(host_err_sent) + {31'd0, $past(host_handshake, 2)});
  a_secure_err_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && !$past(secure_counter_clear[`IPN_CNT_ERR_SENT]) |->
      secure_err_sent == $past(secure_err_sent) + {31'd0, $past(secure_handshake, 2)});
  a_host_rx_tlp :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && !$past(host_counter_clear[`IPN_CNT_RX_TLP]) |->
      host_rx_tlp == $past(host_rx_tlp) + {31'd0, $past(host_ev_valid, 2)} +
      {31'd0, $past(host_cpl_valid, 2)});
  a_secure_rx_tlp :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && !$past(secure_counter_clear[`IPN_CNT_RX_TLP]) |->
      secure_rx_tlp == $past(secure_rx_tlp) + {31'd0, $past(secure_ev_valid, 2)} +
      {31'd0, $past(secure_cpl_valid, 2)});
  a_host_timeouts :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && !$past(host_counter_clear[`IPN_CNT_CPL_TIMEOUT]) |->
      host_timeouts == $past(host_timeouts) + 32'($past(host_timeout_events, 2)));
  a_secure_timeouts :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid2 && !$past(secure_counter_clear[`IPN_CNT_CPL_TIMEOUT]) |->
      secure_timeouts == $past(secure_timeouts) + 32'($past(secure_timeout_events, 2)));

  // Record queues
  a_arrival_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_fill[0+:4] <= 4'd8 && arrival_fill[4+:4] <= 4'd8);
  a_slow_fill : assert property (@(posedge clk) disable iff (!rst_n) slow_fill <= 4'd8);
  a_slow_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && slow_rec_valid && !slow_rec_ready |=>
      slow_rec_valid && $stable(slow_rec_header) &&
      $stable(slow_rec_reason) && $stable(slow_rec_port));

  // Containment
  a_enter_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && $rose(containment) |-> $past(any_event));
  a_leave_needs_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && $fell(containment) |-> $past(contain_exit));
  a_cause_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && containment && $past(containment) |-> $stable(contain_cause));
  a_irq_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |-> irq_events[`IPN_IRQ_CONTAINMENT] == $rose(containment));
  a_irq_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_events[`IPN_IRQ_COMMIT_DONE] == 1'b0 && irq_events[`IPN_IRQ_COMMIT_REFUSED] == 1'b0);

  c_host_full :
  cover property (@(posedge clk) disable iff (!host_rst_n) fill[0+:5] == 5'd16);
  c_two_pushes :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      host_ev_valid && host_cpl_valid && fill[0+:5] < 5'd15);
  c_all_sources :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      host_ev_valid && host_cpl_valid && host_ev_cpl_valid && host_ev_timeout_valid &&
      host_ev_abort_valid);
  c_arrival_deep : cover property (@(posedge clk) disable iff (!rst_n) arrival_fill[0+:4] >= 4'd4);
  c_slow_waits : cover property (@(posedge clk) disable iff (!rst_n) slow_rec_valid && !slow_rec_ready);

endmodule

bind ipn_err_contain ipn_err_contain_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .host_rst_n             (host_rst_n),
    .secure_rst_n           (secure_rst_n),
    .host_ev_valid          (host_ev_valid),
    .secure_ev_valid        (secure_ev_valid),
    .host_cpl_valid         (host_cpl_valid),
    .secure_cpl_valid       (secure_cpl_valid),
    .host_ev_err_type       (host_ev_err_type),
    .secure_ev_err_type     (secure_ev_err_type),
    .host_ev_cpl_valid      (host_ev_cpl_valid),
    .secure_ev_cpl_valid    (secure_ev_cpl_valid),
    .host_ev_timeout_valid  (host_ev_timeout_valid),
    .secure_ev_timeout_valid(secure_ev_timeout_valid),
    .host_ev_abort_valid    (host_ev_abort_valid),
    .secure_ev_abort_valid  (secure_ev_abort_valid),
    .contain_exit           (contain_exit),
    .host_counter_clear     (host_counter_clear),
    .secure_counter_clear   (secure_counter_clear),
    .m_host_err_valid       (m_host_err_valid),
    .m_host_err_ready       (m_host_err_ready),
    .m_host_err_type        (m_host_err_type),
    .m_host_err_header      (m_host_err_header),
    .m_secure_err_valid     (m_secure_err_valid),
    .m_secure_err_ready     (m_secure_err_ready),
    .m_secure_err_type      (m_secure_err_type),
    .m_secure_err_header    (m_secure_err_header),
    .containment            (containment),
    .contain_cause          (contain_cause),
    .host_counters          (host_counters),
    .secure_counters        (secure_counters),
    .irq_events             (irq_events),
    .slow_rec_valid         (slow_rec_valid),
    .slow_rec_ready         (slow_rec_ready),
    .slow_rec_header        (slow_rec_header),
    .slow_rec_reason        (slow_rec_reason),
    .slow_rec_port          (slow_rec_port),
    .fill                   ({g_port[1].request_fill, g_port[0].request_fill}),
    .host_sources           (g_port[0].source_valid),
    .secure_sources         (g_port[1].source_valid),
    .arrival_fill           ({g_port[1].arrival_fill, g_port[0].arrival_fill}),
    .slow_fill              (slow_fill)
);
