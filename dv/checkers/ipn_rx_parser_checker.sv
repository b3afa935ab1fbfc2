// Assertions bound into ipn_rx_parser

`include "ipn_defs.vh"

module ipn_rx_parser_checker (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_rx_valid,
    input wire                            s_rx_eop,
    input wire                            s_rx_ready,
    input wire                            rx_hold,
    input wire                            in_valid,
    input wire                            alloc_valid,
    input wire [    `IPN_MAX_ROWS_W-1:0] alloc_rows,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits,
    input wire                            rx_posted_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input wire                            rx_np_valid,
    input wire                            pay_wr_valid,
    input wire [      `IPN_PQ_ROW_W-1:0] pay_wr_row,
    input wire                            req_valid,
    input wire                            req_posted,
    input wire [        `IPN_KIND_W-1:0] req_kind,
    input wire [         `IPN_HDR_W-1:0] req_header,
    input wire                            req_malformed,
    input wire                            req_has_entry,
    input wire                            req_np_overflow,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits,
    input wire                            cpl_valid,
    input wire                            cpl_beat_valid,
    input wire                            spare_valid,
    input wire                            row_a_valid,
    input wire                            row_b_valid,
    input wire                            tlp_open,
    input wire [                    2:0] row_index
);

  // Failures are counted so that a testbench can refuse to pass
  int failures = 0;

  // A TLP is open on the stream from its first taken beat to its taken end beat
  logic stream_open = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_open <= 1'b0;
    end else if (s_rx_valid && s_rx_ready) begin
      stream_open <= !s_rx_eop;
    end
  end

  // Ready follows reset, and the hold of a one-way entry once no TLP is open
  a_ready_is_reset:
  assert property (@(posedge clk) s_rx_ready == (rst_n && !(rx_hold && !stream_open)))
  else begin
    failures++;
    $error("a_ready_is_reset");
  end

  // A beat offered while the hold is up and no TLP is open is not taken
  a_hold_takes_no_beat:
  assert property (@(posedge clk) disable iff (!rst_n) rx_hold && !stream_open |=> !in_valid)
  else begin
    failures++;
    $error("a_hold_takes_no_beat");
  end

  // Nothing leaves while in reset
  a_quiet_in_reset:
  assert property (@(posedge clk)
      !rst_n |-> !(alloc_valid | pay_wr_valid | req_valid | cpl_valid | cpl_beat_valid))
  else begin
    failures++;
    $error("a_quiet_in_reset");
  end

  // Spare row register
  a_spare_row_overflow:
  assert property (@(posedge clk) disable iff (!rst_n) !(spare_valid & row_a_valid & row_b_valid))
  else begin
    failures++;
    $error("a_spare_row_overflow");
  end
  a_row_index_bound:
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tlp_open |-> row_index <= 3'd5)
  else begin
    failures++;
    $error("a_row_index_bound");
  end

  // Allocation
  a_alloc_bounds:
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> alloc_rows <= 3'd4 && alloc_data_credits <= 9'd256 &&
      ((alloc_rows == 3'd0) == (alloc_data_credits == 9'd0)))
  else begin
    failures++;
    $error("a_alloc_bounds");
  end
  a_rx_posted_with_alloc:
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_posted_valid == alloc_valid &&
      (!alloc_valid || rx_posted_data_credits == alloc_data_credits))
  else begin
    failures++;
    $error("a_rx_posted_with_alloc");
  end
  a_np_or_posted:
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_np_valid && alloc_valid))
  else begin
    failures++;
    $error("a_np_or_posted");
  end

  // Request records
  a_entry_only_posted:
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_has_entry |-> req_posted)
  else begin
    failures++;
    $error("a_entry_only_posted");
  end
  a_np_overflow_only_requests:
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_np_overflow |-> !req_posted && req_kind != `IPN_KIND_RESERVED)
  else begin
    failures++;
    $error("a_np_overflow_only_requests");
  end
  a_no_completion_request:
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_kind != `IPN_KIND_CPL)
  else begin
    failures++;
    $error("a_no_completion_request");
  end
  a_reserved_malformed:
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_kind == `IPN_KIND_RESERVED |-> req_malformed && !req_posted)
  else begin
    failures++;
    $error("a_reserved_malformed");
  end
  a_posted_kinds:
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_posted == (req_kind == `IPN_KIND_MWR || req_kind == `IPN_KIND_MSG ||
      req_kind == `IPN_KIND_MSG_VENDOR1))
  else begin
    failures++;
    $error("a_posted_kinds");
  end
  a_credits_bound:
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_data_credits <= 9'd256)
  else begin
    failures++;
    $error("a_credits_bound");
  end
  a_record_known:
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> !$isunknown({req_posted, req_kind, req_header, req_malformed, req_has_entry}))
  else begin
    failures++;
    $error("a_record_known");
  end
  a_row_known:
  assert property (@(posedge clk) disable iff (!rst_n) pay_wr_valid |-> !$isunknown(pay_wr_row))
  else begin
    failures++;
    $error("a_row_known");
  end

endmodule

bind ipn_rx_parser ipn_rx_parser_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_rx_valid            (s_rx_valid),
    .s_rx_eop              (s_rx_eop),
    .s_rx_ready            (s_rx_ready),
    .rx_hold               (rx_hold),
    .in_valid              (in_valid_reg),
    .alloc_valid           (alloc_valid),
    .alloc_rows            (alloc_rows),
    .alloc_data_credits    (alloc_data_credits),
    .rx_posted_valid       (rx_posted_valid),
    .rx_posted_data_credits(rx_posted_data_credits),
    .rx_np_valid           (rx_np_valid),
    .pay_wr_valid          (pay_wr_valid),
    .pay_wr_row            (pay_wr_row),
    .req_valid             (req_valid),
    .req_posted            (req_posted),
    .req_kind              (req_kind),
    .req_header            (req_header),
    .req_malformed         (req_malformed),
    .req_has_entry         (req_has_entry),
    .req_np_overflow       (req_np_overflow),
    .req_data_credits      (req_data_credits),
    .cpl_valid             (cpl_valid),
    .cpl_beat_valid        (cpl_beat_valid),
    .spare_valid           (spare_valid_reg),
    .row_a_valid           (row_a_valid),
    .row_b_valid           (row_b_valid),
    .tlp_open              (ctx_open_reg),
    .row_index             (ctx_index_reg)
);
