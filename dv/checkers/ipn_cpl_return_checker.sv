// Assertions of the return engine toward the requester port

`include "ipn_defs.vh"

module ipn_cpl_return_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             req_rst_n,
    input wire                             rcpl_valid,
    input wire                             rcpl_ready,
    input wire [  `IPN_CPL_STATUS_W-1:0]   rcpl_status,
    input wire [        `IPN_BCNT_W-1:0]   rcpl_byte_count,
    input wire [       `IPN_LADDR_W-1:0]   rcpl_lower_addr,
    input wire [         `IPN_RID_W-1:0]   rcpl_requester_id,
    input wire [     `IPN_REQ_TAG_W-1:0]   rcpl_tag,
    input wire [    `IPN_RCPL_LEN_W-1:0]   rcpl_length,
    input wire [    `IPN_CBUF_ROW_W-1:0]   rcpl_row,
    input wire [     `IPN_DW_LANE_W-1:0]   rcpl_dw,
    input wire                             rcpl_poison,
    input wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input wire [    `IPN_RCPL_COUNT_W-1:0] accepted,
    input wire [    `IPN_RCPL_COUNT_W-1:0] sent,
    input wire                             rcpl_sent,
    input wire                             close_valid,
    input wire                             head_sync,
    input wire                             head_present,
    input wire                             plan_start_copied,
    input wire                             offer_new,
    input wire                             offer_data,
    input wire [         `IPN_SEQ_W-1:0]   head_stamp,
    input wire [        `IPN_ATTR_W-1:0]   head_attr,
    input wire [         `IPN_SEQ_W-1:0]   ret_retire_count,
    input wire [         `IPN_SEQ_W-1:0]   ret_arrival_count,
    input wire                             head_ended,
    input wire [ `IPN_REQ_BYTES_W-3:0]     arrived_dw
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  localparam integer FieldsW = `IPN_CPL_STATUS_W + `IPN_BCNT_W + `IPN_LADDR_W + `IPN_RID_W +
      `IPN_REQ_TAG_W + `IPN_RCPL_LEN_W + `IPN_CBUF_ROW_W + `IPN_DW_LANE_W + 1 +
      `IPN_RCPL_DATA_CRED_W;

  wire [FieldsW-1:0] fields = {
    rcpl_status,
    rcpl_byte_count,
    rcpl_lower_addr,
    rcpl_requester_id,
    rcpl_tag,
    rcpl_length,
    rcpl_row,
    rcpl_dw,
    rcpl_poison,
    rcpl_data_credits
  };

  // Handshake held until taken, except across a reset of X
  a_rcpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && rcpl_valid && !rcpl_ready |=> !req_rst_n || (rcpl_valid && $stable(fields)));
  a_rcpl_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !req_rst_n |-> !rcpl_valid);

  // Shape of each completion
  a_rcpl_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcpl_valid |-> (rcpl_length <= `IPN_MAX_PAYLOAD_DW) &&
      ((rcpl_status == `IPN_CPL_SC) == (rcpl_length != 0)));
  a_rcpl_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcpl_valid |-> rcpl_data_credits == (rcpl_length + 3) / 4);
  a_rcpl_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcpl_valid |-> rcpl_status == `IPN_CPL_SC || rcpl_status == `IPN_CPL_UR ||
      rcpl_status == `IPN_CPL_CA);
  a_rcpl_no_poison_without_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcpl_valid && rcpl_length == 0 |-> !rcpl_poison);

  // The builder never reports more than it took
  wire [`IPN_RCPL_COUNT_W-1:0] outstanding = accepted - sent;

  a_sent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding[`IPN_RCPL_COUNT_W-1] == 1'b0);
  a_sent_needs_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !req_rst_n)
      rcpl_sent |-> outstanding != 0);

  // A piece closes only from a snapshot of itself
  a_close_on_present_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> head_sync && head_present);

  // The plan's start registers follow the offer and the position
  a_plan_start :
  assert property (@(posedge clk) disable iff (!rst_n || !req_rst_n) plan_start_copied);

  // A completion without Relaxed Ordering is offered only once every posted write its
  // stamp counts has left the queue toward the requester. Once they have left they stay
  // gone, so the check is kept from the cycle it first holds.
  function automatic logic writes_left(input logic [`IPN_SEQ_W-1:0] stamp);
    logic [`IPN_SEQ_W-1:0] ahead;
    ahead = stamp - ret_retire_count;
    return (ahead == 0) || (ahead > ret_arrival_count - ret_retire_count);
  endfunction

  logic                  offer_stamped;
  logic [`IPN_SEQ_W-1:0] offer_stamp;
  logic                  offer_clear;

  always_ff @(posedge clk) begin
    if (offer_new) begin
      offer_stamped <= offer_data && !head_attr[`IPN_ATTR_RO];
      offer_stamp   <= head_stamp;
      offer_clear   <= writes_left(head_stamp);
    end else if (writes_left(offer_stamp)) begin
      offer_clear <= 1'b1;
    end
  end

  // Once the snapshot shows its piece ended, the data it shows never grows. Two cycles in
  // sync show the same piece.
  a_ended_no_new_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_sync && head_present && $past(head_sync && head_present && head_ended) |->
      arrived_dw <= $past(arrived_dw));

  a_cpl_behind_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcpl_valid && offer_stamped |-> offer_clear || writes_left(offer_stamp));

endmodule

bind ipn_cpl_return ipn_cpl_return_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_rst_n        (req_rst_n),
    .rcpl_valid       (rcpl_valid),
    .rcpl_ready       (rcpl_ready),
    .rcpl_status      (rcpl_status),
    .rcpl_byte_count  (rcpl_byte_count),
    .rcpl_lower_addr  (rcpl_lower_addr),
    .rcpl_requester_id(rcpl_requester_id),
    .rcpl_tag         (rcpl_tag),
    .rcpl_length      (rcpl_length),
    .rcpl_row         (rcpl_row),
    .rcpl_dw          (rcpl_dw),
    .rcpl_poison      (rcpl_poison),
    .rcpl_data_credits(rcpl_data_credits),
    .accepted         (accepted_reg),
    .sent             (sent_reg),
    .rcpl_sent        (rcpl_sent),
    .close_valid      (close_valid),
    .head_sync        (head_sync),
    .head_present     (head_present),
    .plan_start_copied(
        plan_position_reg == (offer_reg ? offer_position_reg : position_reg) &&
        plan_consumed_reg == (offer_reg ? offer_consumed_reg : consumed_reg)),
    .offer_new        (offer_new),
    .offer_data       (offer_data),
    .head_stamp       (head_stamp),
    .head_attr        (head_attr),
    .ret_retire_count (ret_retire_count),
    .ret_arrival_count(ret_arrival_count),
    .head_ended       (head_ended),
    .arrived_dw       (arrived_dw)
);
