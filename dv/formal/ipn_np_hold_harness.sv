// Commit hold proof: a held window's non-posted request reaches the translator only
// after the hold, unless it is a receiver overflow

`include "ipn_defs.vh"

module ipn_np_hold_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`IPN_WINDOWS-1:0] hold,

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
    input wire [          `IPN_SEQ_W-1:0] req_stamp
);

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;
  localparam integer CountWidth = $clog2(Depth) + 1;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire                      fwd_valid;
  wire                      fwd_posted;
  wire                      fwd_malformed;
  wire                      fwd_np_overflow;
  wire [`IPN_BAR_HIT_W-1:0] fwd_bar_hit;

  // Requests waiting, counted from the ports alone: a record that does not go on in its
  // own cycle waits, and a record that goes on without one from the parser leaves
  reg  [CountWidth-1:0] waiting_reg;
  wire held = req_valid && !fwd_valid;
  wire released = fwd_valid && !req_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 0;
    end else begin
      waiting_reg <= waiting_reg + held - released;
    end
  end

  // The parser marks a non-posted request beyond the advertised credits as an overflow,
  // and a waiting request still holds its credit. With IPN_INIT_NPH equal to the depth, a
  // request that may wait therefore finds room.
  always @* begin
    if (rst_n && req_valid && !req_posted && !req_malformed && !req_np_overflow) begin
      assume (waiting_reg < Depth);
    end
  end

  wire hits_held = (fwd_bar_hit[`IPN_BAR_HIT_BAR2] && hold[`IPN_WIN_DIRECT]) ||
      (fwd_bar_hit[`IPN_BAR_HIT_BAR4] && hold[`IPN_WIN_LUT]);
  wire passes_np = fwd_valid && req_valid && !fwd_posted && !fwd_malformed;

  always @(posedge clk) begin
    if (rst_n) begin
      a_waiting_bound : assert (waiting_reg <= Depth);

      // Nothing that waits goes on while a window of the side is held
      if (hold != 0) begin
        a_hold_keeps : assert (!released);
      end

      // A non-posted request to a held window goes on only as a receiver overflow, and any
      // other non-posted request goes on in its own cycle only with nothing waiting, so the
      // order is kept
      if (fwd_valid && !fwd_posted && !fwd_malformed && hits_held) begin
        a_hold_window : assert (req_valid && fwd_np_overflow);
      end
      if (passes_np && !fwd_np_overflow) begin
        a_pass_in_order : assert (waiting_reg == 0);
      end

      if (INVARIANTS != 0) begin
        assert (dut.waiting_reg == waiting_reg);
        assert (dut.empty_reg == (waiting_reg == 0));
        assert (dut.full_reg == (waiting_reg == Depth));
        assert (!dut.head_valid_reg || (waiting_reg != 0));
      end
    end
  end

  ipn_np_hold dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold            (hold),
      .req_valid       (req_valid),
      .req_posted      (req_posted),
      .req_kind        (req_kind),
      .req_header      (req_header),
      .req_addr        (req_addr),
      .req_length      (req_length),
      .req_first_be    (req_first_be),
      .req_last_be     (req_last_be),
      .req_requester_id(req_requester_id),
      .req_tag         (req_tag),
      .req_tc          (req_tc),
      .req_attr        (req_attr),
      .req_at          (req_at),
      .req_bar_hit     (req_bar_hit),
      .req_immediate   (req_immediate),
      .req_poisoned    (req_poisoned),
      .req_malformed   (req_malformed),
      .req_has_entry   (req_has_entry),
      .req_sender_full (req_sender_full),
      .req_sender      (req_sender),
      .req_np_overflow (req_np_overflow),
      .req_seq         (req_seq),
      .req_data_credits(req_data_credits),
      .req_stamp       (req_stamp),
      .fwd_valid       (fwd_valid),
      .fwd_posted      (fwd_posted),
      .fwd_kind        (),
      .fwd_header      (),
      .fwd_addr        (),
      .fwd_length      (),
      .fwd_first_be    (),
      .fwd_last_be     (),
      .fwd_requester_id(),
      .fwd_tag         (),
      .fwd_tc          (),
      .fwd_attr        (),
      .fwd_at          (),
      .fwd_bar_hit     (fwd_bar_hit),
      .fwd_immediate   (),
      .fwd_poisoned    (),
      .fwd_malformed   (fwd_malformed),
      .fwd_has_entry   (),
      .fwd_sender_full (),
      .fwd_sender      (),
      .fwd_np_overflow (fwd_np_overflow),
      .fwd_seq         (),
      .fwd_data_credits(),
      .fwd_stamp       ()
  );

endmodule
