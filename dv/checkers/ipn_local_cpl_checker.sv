// Assertions for ipn_local_cpl

`include "ipn_defs.vh"

module ipn_local_cpl_checker (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            np_valid,
    input logic [    `IPN_NP_ACTION_W-1:0] np_action,
    input logic                            bar0_rd_valid,
    input logic                            cpl_valid,
    input logic                            cpl_ready,
    input logic [   `IPN_CPL_STATUS_W-1:0] cpl_status,
    input logic [         `IPN_BCNT_W-1:0] cpl_byte_count,
    input logic [        `IPN_LADDR_W-1:0] cpl_lower_addr,
    input logic [          `IPN_RID_W-1:0] cpl_requester_id,
    input logic [      `IPN_REQ_TAG_W-1:0] cpl_tag,
    input logic [           `IPN_TC_W-1:0] cpl_tc,
    input logic [         `IPN_ATTR_W-1:0] cpl_attr,
    input logic [                     1:0] cpl_length,
    input logic [                    63:0] cpl_data,
    input logic                            cpl_locked,
    input logic                            cpl_stamp_en,
    input logic [          `IPN_SEQ_W-1:0] cpl_stamp,
    input logic                            np_release_valid,
    input logic [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input logic                            queue_push,
    input logic                            queue_pop,
    input logic [                     5:0] queue_count_reg,
    input logic                            data_fresh_reg,
    input logic                            skid_valid_reg,
    input logic                            out_valid_reg
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;

  // Decisions in flight, from the queue write to the credit release
  int outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(queue_push) - int'(np_release_valid);
    end
  end

  // Input contract
  // Forwarded reads belong to the read path and are never queued here
  a_forward_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_valid && (np_action == `IPN_NP_FORWARD) |-> !queue_push);

  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= Depth);

  // Queue bounds
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> (queue_count_reg < Depth) || queue_pop);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_reg != 0);

  a_queue_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= Depth);

  a_release_has_decision :
  assert property (@(posedge clk) disable iff (!rst_n) np_release_valid |-> outstanding > 0);

  // Completion handshake
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      {cpl_status, cpl_byte_count, cpl_lower_addr, cpl_requester_id, cpl_tag, cpl_tc, cpl_attr,
       cpl_length, cpl_data, cpl_locked, cpl_stamp_en, cpl_stamp}
  ));

  a_release_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl_ready |=> np_release_valid);

  // Completion contents
  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_status inside {`IPN_CPL_SC, `IPN_CPL_UR, `IPN_CPL_CA});

  a_data_only_on_success :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> (cpl_status == `IPN_CPL_SC) == (cpl_length != 2'd0));

  a_read_length :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_length != 2'd3);

  a_stamp_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_stamp_en |-> cpl_status == `IPN_CPL_SC);

  a_read_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (cpl_status == `IPN_CPL_SC) |-> !cpl_locked);

  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_reg |-> out_valid_reg);

  // Register data lands one cycle after the read
  a_read_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n) bar0_rd_valid |=> data_fresh_reg);

  // Nothing leaves in the cycle after a reset cycle
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cpl_valid && !np_release_valid && !bar0_rd_valid);

endmodule

bind ipn_local_cpl ipn_local_cpl_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .np_valid               (np_valid),
    .np_action              (np_action),
    .bar0_rd_valid          (bar0_rd_valid),
    .cpl_valid              (cpl_valid),
    .cpl_ready              (cpl_ready),
    .cpl_status             (cpl_status),
    .cpl_byte_count         (cpl_byte_count),
    .cpl_lower_addr         (cpl_lower_addr),
    .cpl_requester_id       (cpl_requester_id),
    .cpl_tag                (cpl_tag),
    .cpl_tc                 (cpl_tc),
    .cpl_attr               (cpl_attr),
    .cpl_length             (cpl_length),
    .cpl_data               (cpl_data),
    .cpl_locked             (cpl_locked),
    .cpl_stamp_en           (cpl_stamp_en),
    .cpl_stamp              (cpl_stamp),
    .np_release_valid       (np_release_valid),
    .np_release_data_credits(np_release_data_credits),
    .queue_push             (queue_push),
    .queue_pop              (queue_pop),
    .queue_count_reg        (queue_count_reg),
    .data_fresh_reg         (data_fresh_reg),
    .skid_valid_reg         (skid_valid_reg),
    .out_valid_reg          (out_valid_reg)
);
