// Commit hold of one port's non-posted requests, between the parser and the translator.
// While a commit holds one of this side's windows, non-posted requests to it wait in a
// FIFO and posted requests go past them. Once a request waits, every later non-posted
// request of the port waits behind it, so non-posted requests keep their arrival order.
// Waiting requests re-enter translation after the flip, in cycles without a new record
// from the parser, and are decided under the new set. A receiver overflow never waits.

`include "ipn_defs.vh"

module ipn_np_hold (
    input wire clk,
    input wire rst_n,

    input wire [`IPN_WINDOWS-1:0] hold,

    // from the parser
    input wire                            req_valid,
    input wire                            req_posted,
    input wire [         `IPN_KIND_W-1:0] req_kind,
    input wire [          `IPN_HDR_W-1:0] req_header,
    input wire [         `IPN_ADDR_W-1:0] req_addr,
    input wire [          `IPN_LEN_W-1:0] req_length,
    input wire [           `IPN_BE_W-1:0] req_first_be,
    input wire [           `IPN_BE_W-1:0] req_last_be,
    input wire [          `IPN_RID_W-1:0] req_requester_id,
    input wire [      `IPN_REQ_TAG_W-1:0] req_tag,
    input wire [           `IPN_TC_W-1:0] req_tc,
    input wire [         `IPN_ATTR_W-1:0] req_attr,
    input wire [                     1:0] req_at,
    input wire [      `IPN_BAR_HIT_W-1:0] req_bar_hit,
    input wire [                    63:0] req_immediate,
    input wire                            req_poisoned,
    input wire                            req_malformed,
    input wire                            req_has_entry,
    input wire                            req_sender_full,
    input wire                            req_sender,
    input wire                            req_np_overflow,
    input wire [          `IPN_SEQ_W-1:0] req_seq,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits,
    input wire [          `IPN_SEQ_W-1:0] req_stamp,

    // to the translator
    output wire                            fwd_valid,
    output wire                            fwd_posted,
    output wire [         `IPN_KIND_W-1:0] fwd_kind,
    output wire [          `IPN_HDR_W-1:0] fwd_header,
    output wire [         `IPN_ADDR_W-1:0] fwd_addr,
    output wire [          `IPN_LEN_W-1:0] fwd_length,
    output wire [           `IPN_BE_W-1:0] fwd_first_be,
    output wire [           `IPN_BE_W-1:0] fwd_last_be,
    output wire [          `IPN_RID_W-1:0] fwd_requester_id,
    output wire [      `IPN_REQ_TAG_W-1:0] fwd_tag,
    output wire [           `IPN_TC_W-1:0] fwd_tc,
    output wire [         `IPN_ATTR_W-1:0] fwd_attr,
    output wire [                     1:0] fwd_at,
    output wire [      `IPN_BAR_HIT_W-1:0] fwd_bar_hit,
    output wire [                    63:0] fwd_immediate,
    output wire                            fwd_poisoned,
    output wire                            fwd_malformed,
    output wire                            fwd_has_entry,
    output wire                            fwd_sender_full,
    output wire                            fwd_sender,
    output wire                            fwd_np_overflow,
    output wire [          `IPN_SEQ_W-1:0] fwd_seq,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] fwd_data_credits,
    output wire [          `IPN_SEQ_W-1:0] fwd_stamp
);

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;
  localparam integer PtrWidth = $clog2(Depth);

  // Held record layout
  localparam integer RecStamp = 0;
  localparam integer RecCredits = RecStamp + `IPN_SEQ_W;
  localparam integer RecMalformed = RecCredits + `IPN_TLP_DATA_CRED_W;
  localparam integer RecPoisoned = RecMalformed + 1;
  localparam integer RecBarHit = RecPoisoned + 1;
  localparam integer RecAt = RecBarHit + `IPN_BAR_HIT_W;
  localparam integer RecAttr = RecAt + 2;
  localparam integer RecTc = RecAttr + `IPN_ATTR_W;
  localparam integer RecTag = RecTc + `IPN_TC_W;
  localparam integer RecRequester = RecTag + `IPN_REQ_TAG_W;
  localparam integer RecLastBe = RecRequester + `IPN_RID_W;
  localparam integer RecFirstBe = RecLastBe + `IPN_BE_W;
  localparam integer RecLength = RecFirstBe + `IPN_BE_W;
  localparam integer RecAddr = RecLength + `IPN_LEN_W;
  localparam integer RecHeader = RecAddr + `IPN_ADDR_W;
  localparam integer RecKind = RecHeader + `IPN_HDR_W;
  localparam integer RecWidth = RecKind + `IPN_KIND_W;

  reg  [  PtrWidth:0] wr_ptr_reg;
  reg  [  PtrWidth:0] rd_ptr_reg;
  reg                 head_valid_reg;
  reg  [  PtrWidth:0] waiting_reg;
  reg                 empty_reg;
  reg                 full_reg;
  wire [  PtrWidth:0] waiting_next;

  wire [RecWidth-1:0] push_record;
  wire [RecWidth-1:0] head_record;
  wire                queue_empty;
  wire                queue_full;
  wire                window_held;
  wire                push;
  wire                pop;
  wire                fetch;

  // Empty and full are kept in flops, because push decides the record's path to the
  // translator and must not wait for a count compare
  assign queue_empty = empty_reg;

  // A request waits when its own window is held, or when an earlier one already waits
  assign window_held = (req_bar_hit[`IPN_BAR_HIT_BAR2] && hold[`IPN_WIN_DIRECT]) ||
      (req_bar_hit[`IPN_BAR_HIT_BAR4] && hold[`IPN_WIN_LUT]);
  // Malformed requests and receiver overflows are answered by no one, so they never need
  // to wait. The parser's credit check keeps the FIFO from filling, and the checker asserts
  // that no request to hold finds it full.
  assign queue_full = full_reg;
  assign push = req_valid && !req_posted && !req_malformed && !req_np_overflow && !queue_full &&
      (window_held || !queue_empty);

  // Held requests go on only after every hold of this side has dropped, and only in a
  // cycle the parser leaves free, because the translator takes one record per cycle.
  assign pop = head_valid_reg && (hold == {`IPN_WINDOWS{1'b0}}) && !req_valid;
  assign waiting_next = waiting_reg + {{PtrWidth{1'b0}}, push} - {{PtrWidth{1'b0}}, pop};
  // Entries still in the RAM are the waiting ones less the head
  assign fetch = (waiting_reg != {{PtrWidth{1'b0}}, head_valid_reg}) && (!head_valid_reg || pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {(PtrWidth + 1) {1'b0}};
      rd_ptr_reg     <= {(PtrWidth + 1) {1'b0}};
      head_valid_reg <= 1'b0;
      waiting_reg    <= {(PtrWidth + 1) {1'b0}};
      empty_reg      <= 1'b1;
      full_reg       <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      waiting_reg <= waiting_next;
      empty_reg <= (waiting_next == {(PtrWidth + 1) {1'b0}});
      full_reg <= (waiting_next == Depth[PtrWidth:0]);
      if (fetch) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  assign push_record = {
    req_kind,
    req_header,
    req_addr,
    req_length,
    req_first_be,
    req_last_be,
    req_requester_id,
    req_tag,
    req_tc,
    req_attr,
    req_at,
    req_bar_hit,
    req_poisoned,
    req_malformed,
    req_data_credits,
    req_stamp
  };

  // The RAM output holds the head between fetches
  ipn_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(RecWidth)
  ) u_held_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg[PtrWidth-1:0]),
      .wr_data(push_record),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg[PtrWidth-1:0]),
      .rd_data(head_record)
  );

  // Output select
  wire pass;

  assign pass = req_valid && !push;

  assign fwd_valid = pass || pop;
  assign fwd_posted = pass ? req_posted : 1'b0;
  assign fwd_kind = pass ? req_kind : head_record[RecKind+:`IPN_KIND_W];
  assign fwd_header = pass ? req_header : head_record[RecHeader+:`IPN_HDR_W];
  assign fwd_addr = pass ? req_addr : head_record[RecAddr+:`IPN_ADDR_W];
  assign fwd_length = pass ? req_length : head_record[RecLength+:`IPN_LEN_W];
  assign fwd_first_be = pass ? req_first_be : head_record[RecFirstBe+:`IPN_BE_W];
  assign fwd_last_be = pass ? req_last_be : head_record[RecLastBe+:`IPN_BE_W];
  assign fwd_requester_id = pass ? req_requester_id : head_record[RecRequester+:`IPN_RID_W];
  assign fwd_tag = pass ? req_tag : head_record[RecTag+:`IPN_REQ_TAG_W];
  assign fwd_tc = pass ? req_tc : head_record[RecTc+:`IPN_TC_W];
  assign fwd_attr = pass ? req_attr : head_record[RecAttr+:`IPN_ATTR_W];
  assign fwd_at = pass ? req_at : head_record[RecAt+:2];
  assign fwd_bar_hit = pass ? req_bar_hit : head_record[RecBarHit+:`IPN_BAR_HIT_W];
  assign fwd_immediate = pass ? req_immediate : 64'd0;
  assign fwd_poisoned = pass ? req_poisoned : head_record[RecPoisoned];
  assign fwd_malformed = pass ? req_malformed : head_record[RecMalformed];
  assign fwd_has_entry = pass ? req_has_entry : 1'b0;
  assign fwd_sender_full = pass ? req_sender_full : 1'b0;
  assign fwd_sender = pass ? req_sender : 1'b0;
  assign fwd_np_overflow = pass ? req_np_overflow : 1'b0;
  assign fwd_seq = pass ? req_seq : {`IPN_SEQ_W{1'b0}};
  assign fwd_data_credits = pass ? req_data_credits : head_record[RecCredits+:`IPN_TLP_DATA_CRED_W];
  assign fwd_stamp = pass ? req_stamp : head_record[RecStamp+:`IPN_SEQ_W];


endmodule
