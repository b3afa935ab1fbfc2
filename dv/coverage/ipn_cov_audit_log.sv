// Cover points bound into ipn_audit_log: the log full, and a record of every audit reason
// and error type offered to it

`include "ipn_defs.vh"

module ipn_cov_audit_log (
    input wire                       clk,
    input wire                       rst_n,
    input wire [                8:0] log_count,
    input wire                       host_valid,
    input wire [  `IPN_REASON_W-1:0] host_reason,
    input wire [`IPN_ERR_TYPE_W-1:0] host_err_type,
    input wire                       secure_valid,
    input wire [  `IPN_REASON_W-1:0] secure_reason,
    input wire [`IPN_ERR_TYPE_W-1:0] secure_err_type,
    input wire                       slow_valid,
    input wire [  `IPN_REASON_W-1:0] slow_reason,
    input wire [`IPN_ERR_TYPE_W-1:0] slow_err_type
);

  audit_log_full: cover property (@(posedge clk) rst_n && log_count == 9'd256);

  function automatic logic offered(input logic [`IPN_REASON_W-1:0] reason,
                                   input logic [`IPN_ERR_TYPE_W-1:0] err_type,
                                   input logic by_reason);
    logic [2:0] valid;
    logic [2:0] match;
    valid = {host_valid, secure_valid, slow_valid};
    if (by_reason) match = {host_reason == reason, secure_reason == reason, slow_reason == reason};
    else match = {host_err_type == err_type, secure_err_type == err_type, slow_err_type == err_type};
    return |(valid & match);
  endfunction

  // Audit reasons
  audit_reason_0_commit: cover property (@(posedge clk) rst_n && offered(4'd0, 5'd0, 1'b1));
  audit_reason_1_malformed: cover property (@(posedge clk) rst_n && offered(4'd1, 5'd0, 1'b1));
  audit_reason_2_poisoned: cover property (@(posedge clk) rst_n && offered(4'd2, 5'd0, 1'b1));
  audit_reason_3_unsupported_type: cover property (
      @(posedge clk) rst_n && offered(4'd3, 5'd0, 1'b1));
  audit_reason_4_oneway_receiver_bar0: cover property (
      @(posedge clk) rst_n && offered(4'd4, 5'd0, 1'b1));
  audit_reason_5_bar0_size: cover property (@(posedge clk) rst_n && offered(4'd5, 5'd0, 1'b1));
  audit_reason_6_outside_window: cover property (
      @(posedge clk) rst_n && offered(4'd6, 5'd0, 1'b1));
  audit_reason_7_oneway_sender_np: cover property (
      @(posedge clk) rst_n && offered(4'd7, 5'd0, 1'b1));
  audit_reason_8_dest_unavailable: cover property (
      @(posedge clk) rst_n && offered(4'd8, 5'd0, 1'b1));
  audit_reason_9_oneway_or_contained: cover property (
      @(posedge clk) rst_n && offered(4'd9, 5'd0, 1'b1));
  audit_reason_10_policy: cover property (@(posedge clk) rst_n && offered(4'd10, 5'd0, 1'b1));
  audit_reason_11_secure_range: cover property (
      @(posedge clk) rst_n && offered(4'd11, 5'd0, 1'b1));
  audit_reason_12_overflow: cover property (@(posedge clk) rst_n && offered(4'd12, 5'd0, 1'b1));
  audit_reason_13_unexpected_cpl: cover property (
      @(posedge clk) rst_n && offered(4'd13, 5'd0, 1'b1));
  audit_reason_14_no_read_path: cover property (
      @(posedge clk) rst_n && offered(4'd14, 5'd0, 1'b1));
  audit_reason_15_discarded: cover property (@(posedge clk) rst_n && offered(4'd15, 5'd0, 1'b1));

  // Error types of the records
  audit_err_none: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_NONE, 1'b0));
  audit_err_poisoned: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_POISONED, 1'b0));
  audit_err_cpl_timeout: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_CPL_TIMEOUT, 1'b0));
  audit_err_completer_abort: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_COMPLETER_ABORT, 1'b0));
  audit_err_unexpected_cpl: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_UNEXPECTED_CPL, 1'b0));
  audit_err_receiver_overflow: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_RECEIVER_OVERFLOW, 1'b0));
  audit_err_malformed: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_MALFORMED, 1'b0));
  audit_err_unsupported: cover property (
      @(posedge clk) rst_n && offered(4'd0, `IPN_ERR_UNSUPPORTED, 1'b0));

endmodule

bind ipn_audit_log ipn_cov_audit_log u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .log_count      (log_count),
    .host_valid     (host_rec_valid),
    .host_reason    (host_rec_reason),
    .host_err_type  (host_rec_err_type),
    .secure_valid   (secure_rec_valid),
    .secure_reason  (secure_rec_reason),
    .secure_err_type(secure_rec_err_type),
    .slow_valid     (slow_rec_valid && slow_rec_ready),
    .slow_reason    (slow_rec_reason),
    .slow_err_type  (slow_rec_err_type)
);
