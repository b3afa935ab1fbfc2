// Assertions for ipn_xlate

`include "ipn_defs.vh"

module ipn_xlate_checker #(
    parameter integer SIDE        = 0,
    parameter integer DOORBELL_EN = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic                        req_posted,
    input logic [     `IPN_KIND_W-1:0] req_kind,
    input logic [      `IPN_HDR_W-1:0] req_header,
    input logic                        req_has_entry,
    input logic                        req_sender_full,
    input logic                        req_sender,
    input logic                        req_np_overflow,
    input logic [      `IPN_SEQ_W-1:0] req_seq,
    input logic [      `IPN_RID_W-1:0] req_requester_id,
    input logic [  `IPN_REQ_TAG_W-1:0] req_tag,
    input logic                        live_epoch,
    input logic [                 1:0] oneway_enable,
    input logic [                 1:0] oneway_dir,
    input logic                        posted_filter,
    input logic                        peer_posted_filter,
    input logic                        records_clear,
    input logic                        registers_now,
    input logic                        bar0_write_pending,
    input logic                        rec_wr_valid,
    input logic [      `IPN_SEQ_W-1:0] rec_wr_seq,
    input logic [`IPN_PREC_KIND_W-1:0] rec_wr_kind,
    input logic                        reg_wr_valid,
    input logic [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset,
    input logic                        np_valid,
    input logic [`IPN_NP_ACTION_W-1:0] np_action,
    input logic [     `IPN_KIND_W-1:0] np_kind,
    input logic [      `IPN_RID_W-1:0] np_requester_id,
    input logic [  `IPN_REQ_TAG_W-1:0] np_tag,
    input logic [      `IPN_LEN_W-1:0] np_length,
    input logic [     `IPN_ADDR_W-1:0] np_addr,
    input logic                        ev_valid,
    input logic [ `IPN_ERR_TYPE_W-1:0] ev_err_type,
    input logic [   `IPN_REASON_W-1:0] ev_reason,
    input logic                        ev_posted,
    input logic                        ev_forwarded,
    input logic [      `IPN_HDR_W-1:0] ev_header
);

  localparam integer Latency = 4;
  localparam integer SideBit = SIDE % 2;
  localparam integer ScratchDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;

  // rst_n in the last Latency cycles. A property that looks back that far starts only once
  // all of them are high, because a reset of one cycle changes the state it looks back on.
  logic [Latency-1:0] past_rst_n;
  wire                latency_valid = &past_rst_n;

  always_ff @(posedge clk) past_rst_n <= {past_rst_n[Latency-2:0], rst_n};

  // One-way role as a record samples it on entry
  logic entry_receiver_live;
  logic entry_sender_live;

  assign entry_receiver_live = oneway_enable[live_epoch] &&
      (oneway_dir[live_epoch] != SideBit[0]);
  assign entry_sender_live = oneway_enable[live_epoch] && (oneway_dir[live_epoch] == SideBit[0]);

  // One-way mode in the live set, named so that $past samples a plain signal: Verilator 5.052
  // refuses a variable bit select inside $past of a larger expression
  logic live_oneway;

  assign live_oneway = oneway_enable[live_epoch];

  // Either port's entry filter is up and nothing of the port is ahead in its queue
  logic filter_clear;

  assign filter_clear = (posted_filter || peer_posted_filter) && records_clear;

  // A posted request whose start beat came while its port was the live sender, carried to
  // the cycle of its decision
  logic [Latency-2:0] started_sender_past;
  logic               started_sender;

  always_ff @(posedge clk) begin
    started_sender_past <= {started_sender_past[Latency-3:0], req_valid && req_posted && req_sender};
  end

  assign started_sender = started_sender_past[Latency-2];

  logic [`IPN_BAR0_OFFSET_W-3:0] scratch_rel;

  assign scratch_rel = reg_wr_offset - ScratchDw[`IPN_BAR0_OFFSET_W-3:0];

  // Input contract
  a_no_completion_kind :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_kind != `IPN_KIND_CPL);

  a_posted_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_posted |->
      req_kind inside {`IPN_KIND_MWR, `IPN_KIND_MSG, `IPN_KIND_MSG_VENDOR1});

  a_np_without_entry :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_posted |-> !req_has_entry);

  a_np_overflow_of_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_np_overflow |-> !req_posted && (req_kind != `IPN_KIND_RESERVED));

  a_sender_full_without_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_sender_full |-> req_posted && !req_has_entry);

  a_sender_full_is_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_sender_full |-> req_sender);

  // One event per record at a fixed latency
  a_event_follows_record :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##Latency ev_valid);

  a_event_has_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid |-> $past(req_valid, Latency));

  a_event_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid |-> ev_header == $past(
      req_header, Latency
  ));

  // Outputs ride with their event
  a_record_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid |-> ev_valid && ev_posted);

  a_record_for_every_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid && ev_posted |-> rec_wr_valid == $past(req_has_entry, Latency));

  a_no_record_without_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && rec_wr_valid |-> $past(req_valid && req_posted && req_has_entry, Latency));

  // The receiver, live or filtered during entry, queues nothing toward the sender. A record
  // of a write to its own registers stays in its queue and is applied back to it.
  a_receiver_queues_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && rec_wr_valid && $past(entry_receiver_live || posted_filter, Latency) |->
      rec_wr_kind inside {`IPN_PREC_SKIP, `IPN_PREC_REGISTER});

  // The receiver reads nothing through the bridge, counts no overflow drop on the sender and
  // writes no scratchpad, and the sender forwards no read (proofs roles_host and roles_secure)
  a_receiver_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && np_valid && $past(entry_receiver_live, Latency) |->
      np_action != `IPN_NP_FORWARD);

  a_receiver_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid &&
      $past(entry_receiver_live || (posted_filter && req_posted), Latency) |->
      !((ev_reason == `IPN_REASON_OVERFLOW) && (ev_err_type == `IPN_ERR_NONE)));

  a_receiver_no_scratchpad :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && reg_wr_valid &&
      $past(entry_receiver_live || (posted_filter && req_posted), Latency) |->
      scratch_rel >= `IPN_SCRATCHPADS);

  a_sender_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && np_valid && $past(entry_sender_live, Latency) |->
      np_action != `IPN_NP_FORWARD);

  // A register write takes effect when decided while the live set has one-way mode on, for
  // a request that started as the live sender, or while either port's entry filter is up
  // with nothing of the port ahead in its queue. Otherwise it waits as a record, and a record
  // decided under the rule is never a register record (proofs roles_host and roles_secure).
  a_registers_now_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && $past(req_valid, Latency - 1) |->
      registers_now == (live_oneway || started_sender || filter_clear));

  a_register_record_needs_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER) |-> !$past(registers_now));

  a_oneway_no_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && rec_wr_valid &&
      $past(live_oneway || started_sender || filter_clear) |->
      rec_wr_kind != `IPN_PREC_REGISTER);

  // Outside the rule a register write waits as a record, so only a build without doorbells
  // writes it at the decision
  a_register_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && reg_wr_valid |->
      (DOORBELL_EN == 0) || $past(live_oneway || started_sender || filter_clear));

  // A posted BAR0 write holds the one-way entry in each of the three cycles before its
  // decision, so the flip two cycles after its condition never finds it decided under the
  // old live set
  a_bar0_write_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid &&
      (reg_wr_valid || (rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER))) |->
      $past(bar0_write_pending, 1) && $past(bar0_write_pending, 2) &&
      $past(bar0_write_pending, 3));

  a_register_record_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER) |-> !reg_wr_valid);

  a_record_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && rec_wr_valid |-> rec_wr_seq == $past(
      req_seq, Latency
  ));

  a_np_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) np_valid |-> ev_valid && !ev_posted);

  a_np_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && np_valid |-> np_requester_id == $past(
      req_requester_id, Latency
  ) && np_tag == $past(
      req_tag, Latency
  ));

  a_np_for_every_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid && !ev_posted && ($past(
      req_kind, Latency
  ) != `IPN_KIND_RESERVED) && !$past(
      req_np_overflow, Latency
  ) |-> np_valid);

  // A non-posted request beyond the credits is reported, never answered or forwarded
  a_np_overflow_silent :
  assert property (@(posedge clk) disable iff (!rst_n) latency_valid && ev_valid && $past(
      req_np_overflow, Latency
  ) |-> !np_valid && !ev_forwarded && (ev_err_type == `IPN_ERR_RECEIVER_OVERFLOW));

  // A sender's register write without an entry still executes, a ring of it as an overflow drop
  a_register_write_is_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && reg_wr_valid |-> ev_valid && ev_posted && (ev_err_type == `IPN_ERR_NONE) &&
      (rec_wr_valid ? (rec_wr_kind != `IPN_PREC_FORWARD) && (ev_reason == `IPN_REASON_NONE) :
       $past(req_sender_full, Latency) &&
       (ev_reason inside {`IPN_REASON_NONE, `IPN_REASON_OVERFLOW})));

  // Decisions this build can take
  a_np_action_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_valid |-> np_action inside {`IPN_NP_UR, `IPN_NP_CA, `IPN_NP_BAR0_READ, `IPN_NP_DROP,
          `IPN_NP_FORWARD});

  a_np_forward_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_valid |-> (np_action == `IPN_NP_FORWARD) == ev_forwarded);

  a_np_not_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) np_valid |-> np_kind != `IPN_KIND_RESERVED);

  a_drop_is_malformed :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_valid && (np_action == `IPN_NP_DROP) |-> ev_reason == `IPN_REASON_MALFORMED);

  a_bar0_read_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_valid && (np_action == `IPN_NP_BAR0_READ) |->
      (np_length == 10'd1) || ((np_length == 10'd2) && !np_addr[2]));

  if (DOORBELL_EN == 0) begin : g_no_doorbell
    a_no_doorbell :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_wr_valid |-> rec_wr_kind inside {`IPN_PREC_FORWARD, `IPN_PREC_SKIP});
  end

  a_forward_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && ev_forwarded && ev_posted |-> rec_wr_valid && (rec_wr_kind == `IPN_PREC_FORWARD) &&
      (ev_err_type == `IPN_ERR_NONE) && (ev_reason == `IPN_REASON_NONE));

  a_forward_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr_valid && (rec_wr_kind == `IPN_PREC_FORWARD) |-> ev_forwarded);

  a_error_type_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> ev_err_type inside {`IPN_ERR_NONE, `IPN_ERR_POISONED,
          `IPN_ERR_COMPLETER_ABORT, `IPN_ERR_RECEIVER_OVERFLOW, `IPN_ERR_MALFORMED,
          `IPN_ERR_UNSUPPORTED});

  // Overflow is a receiver overflow, except for a posted TLP that found no room while its port
  // was the one-way sender, which is a silent drop whatever the mode at its decision
  a_overflow_without_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid && (ev_reason == `IPN_REASON_OVERFLOW) |->
      !rec_wr_valid && !np_valid && !ev_forwarded &&
      (ev_posted ? !$past(req_has_entry, Latency) : $past(req_np_overflow, Latency)) &&
      (ev_err_type == ($past(req_sender_full, Latency) ? `IPN_ERR_NONE :
                                                          `IPN_ERR_RECEIVER_OVERFLOW)));

  a_sender_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      latency_valid && ev_valid && $past(req_sender_full, Latency) |->
      ev_err_type != `IPN_ERR_RECEIVER_OVERFLOW);

  // Secure ranges guard host-to-secure traffic only
  if (SIDE != 0) begin : g_secure_side
    a_no_secure_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_valid |-> ev_reason != `IPN_REASON_SECURE_RANGE);
  end

  // Posted refusals after rule 5 are logged but never reported
  a_posted_refusal_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && ev_posted && (ev_reason inside {`IPN_REASON_DEST_UNAVAILABLE,
          `IPN_REASON_ONEWAY_OR_CONTAINED, `IPN_REASON_POLICY, `IPN_REASON_SECURE_RANGE,
          `IPN_REASON_ONEWAY_RECEIVER_BAR0}) |-> ev_err_type == `IPN_ERR_NONE);

  // Nothing leaves in the cycle after a reset cycle
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !ev_valid && !rec_wr_valid && !np_valid &&
      !reg_wr_valid);

endmodule

bind ipn_xlate ipn_xlate_checker #(
    .SIDE       (SIDE),
    .DOORBELL_EN(DOORBELL_EN)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       (req_valid),
    .req_posted      (req_posted),
    .req_kind        (req_kind),
    .req_header      (req_header),
    .req_has_entry   (req_has_entry),
    .req_sender_full (req_sender_full),
    .req_sender      (req_sender),
    .req_np_overflow (req_np_overflow),
    .req_seq         (req_seq),
    .req_requester_id(req_requester_id),
    .req_tag         (req_tag),
    .live_epoch      (live_epoch),
    .oneway_enable   (oneway_enable),
    .oneway_dir      (oneway_dir),
    .posted_filter   (posted_filter),
    .peer_posted_filter(peer_posted_filter),
    .records_clear   (records_clear),
    .registers_now   (decide_registers_now),
    .bar0_write_pending(bar0_write_pending),
    .rec_wr_valid    (rec_wr_valid),
    .rec_wr_seq      (rec_wr_seq),
    .rec_wr_kind     (rec_wr_kind),
    .reg_wr_valid    (reg_wr_valid),
    .reg_wr_offset   (reg_wr_offset),
    .np_valid        (np_valid),
    .np_action       (np_action),
    .np_kind         (np_kind),
    .np_requester_id (np_requester_id),
    .np_tag          (np_tag),
    .np_length       (np_length),
    .np_addr         (np_addr),
    .ev_valid        (ev_valid),
    .ev_err_type     (ev_err_type),
    .ev_reason       (ev_reason),
    .ev_posted       (ev_posted),
    .ev_forwarded    (ev_forwarded),
    .ev_header       (ev_header)
);
