// Return engine proof: a completion without Relaxed Ordering is offered only once every
// posted write its stamp counts has left the queue toward the requester

`include "ipn_defs.vh"

module ipn_return_order_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire [`IPN_MPS_W-1:0] req_cfg_mps,

    // Posted queue toward the requester
    input wire write_arrives,
    input wire write_retires,
    input wire queue_flush,

    // Tracker: a completion's arrival takes the queue's arrival count as the piece's stamp
    input wire stamp_capture,

    input wire                         head_sync,
    input wire                         head_present,
    input wire [   `IPN_GRANULE_W-1:0] head_granule,
    input wire [`IPN_GRANULE_DW_W-1:0] head_addr_dw,
    input wire [                  1:0] head_first_byte,
    input wire [         `IPN_LEN_W:0] head_length,
    input wire [ `IPN_REQ_BYTES_W-1:0] head_bytes,
    input wire [ `IPN_REQ_BYTES_W-1:0] head_received,
    input wire                         head_waiting,
    input wire                         head_complete,
    input wire                         head_tag_held,
    input wire [                  1:0] head_status,
    input wire                         head_orphan,
    input wire                         head_ended,
    input wire [                  1:0] head_request_status,
    input wire [`IPN_REQ_SERIAL_W-1:0] head_serial,
    input wire                         head_poison,
    input wire [ `IPN_PIECE_ROW_W-1:0] head_poison_lo,
    input wire [ `IPN_PIECE_ROW_W-1:0] head_poison_hi,
    input wire [       `IPN_RID_W-1:0] head_requester_id,
    input wire [   `IPN_REQ_TAG_W-1:0] head_orig_tag,
    input wire [        `IPN_TC_W-1:0] head_tc,
    input wire [      `IPN_ATTR_W-1:0] head_attr,
    input wire [ `IPN_REQ_BYTES_W-1:0] head_remaining,
    input wire                         head_first,
    input wire                         head_last,
    input wire                         head_dead,
    input wire                         head_epoch,
    input wire                         rcpl_ready,
    input wire                         rcpl_sent
);

  localparam integer SeqW = `IPN_SEQ_W;
  localparam integer Entries = `IPN_PQ_ENTRIES;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Queue counts
  wire [SeqW-1:0] arrival_count;
  wire [SeqW-1:0] retire_count;
  wire [SeqW-1:0] queued;

  ipn_write_counts #(
      .SeqW   (SeqW),
      .Entries(Entries)
  ) u_counts (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_arrives(write_arrives),
      .write_retires(write_retires),
      .queue_flush  (queue_flush),
      .arrival_count(arrival_count),
      .retire_count (retire_count),
      .queued       (queued)
  );

  // The head piece's stamp, and how many writes it counts that are still queued
  reg [SeqW-1:0] stamp_reg;
  reg [SeqW-1:0] ahead_reg;
  wire retired_one = write_retires && !queue_flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_reg <= 0;
      ahead_reg <= 0;
    end else if (stamp_capture) begin
      stamp_reg <= arrival_count;
      ahead_reg <= queue_flush ? 0 : queued - {{(SeqW - 1) {1'b0}}, retired_one};
    end else if (queue_flush) begin
      ahead_reg <= 0;
    end else if (retired_one && (ahead_reg != 0)) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // The offer keeps what its piece counted when it was loaded
  wire offer_new = dut.offer_new;
  wire offer_data = dut.offer_data;
  reg offer_stamped_reg;
  reg [SeqW-1:0] offer_ahead_reg;
  wire [SeqW-1:0] ahead_now = queue_flush ? 0 : (ahead_reg != 0 && retired_one) ?
      ahead_reg - 1'b1 : ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_stamped_reg <= 1'b0;
      offer_ahead_reg   <= 0;
    end else if (offer_new) begin
      offer_stamped_reg <= offer_data && !head_attr[`IPN_ATTR_RO];
      offer_ahead_reg   <= ahead_now;
    end else if (queue_flush) begin
      offer_ahead_reg <= 0;
    end else if (retired_one && (offer_ahead_reg != 0)) begin
      offer_ahead_reg <= offer_ahead_reg - 1'b1;
    end
  end

  wire rcpl_valid;

  // Helper invariants: the writes counted are still queued, and the stamp check follows them
  wire counts_ok = (queued <= Entries) && (ahead_reg <= queued) &&
      (ahead_reg == 0 || (stamp_reg - retire_count == ahead_reg)) &&
      (offer_ahead_reg <= queued) &&
      (offer_ahead_reg == 0 || !offer_stamped_reg ||
       (dut.offer_stamp_reg - retire_count == offer_ahead_reg)) &&
      (dut.offer_stamped_reg == offer_stamped_reg || !dut.offer_reg) &&
      (!dut.stamp_ok_reg || !offer_stamped_reg || offer_ahead_reg == 0 || !dut.offer_reg);

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (counts_ok);
      end
      if (rcpl_valid && offer_stamped_reg) begin
        a_cpl_behind_writes : assert (offer_ahead_reg == 0);
      end
    end
  end

  ipn_cpl_return dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_rst_n          (req_rst_n),
      .req_cfg_mps        (req_cfg_mps),
      .ret_retire_count   (retire_count),
      .ret_arrival_count  (arrival_count),
      .head_sync          (head_sync),
      .head_present       (head_present),
      .head_granule       (head_granule),
      .head_addr_dw       (head_addr_dw),
      .head_first_byte    (head_first_byte),
      .head_length        (head_length),
      .head_bytes         (head_bytes),
      .head_received      (head_received),
      .head_waiting       (head_waiting),
      .head_complete      (head_complete),
      .head_tag_held      (head_tag_held),
      .head_status        (head_status),
      .head_orphan        (head_orphan),
      .head_ended         (head_ended),
      .head_request_status(head_request_status),
      .head_serial        (head_serial),
      .head_stamp         (stamp_reg),
      .head_poison        (head_poison),
      .head_poison_lo     (head_poison_lo),
      .head_poison_hi     (head_poison_hi),
      .head_requester_id  (head_requester_id),
      .head_orig_tag      (head_orig_tag),
      .head_tc            (head_tc),
      .head_attr          (head_attr),
      .head_remaining     (head_remaining),
      .head_first         (head_first),
      .head_last          (head_last),
      .head_dead          (head_dead),
      .close_valid        (),
      .close_mark         (),
      .sent_count         (),
      .rcpl_valid         (rcpl_valid),
      .rcpl_ready         (rcpl_ready),
      .rcpl_status        (),
      .rcpl_byte_count    (),
      .rcpl_lower_addr    (),
      .rcpl_requester_id  (),
      .rcpl_tag           (),
      .rcpl_tc            (),
      .rcpl_attr          (),
      .rcpl_length        (),
      .rcpl_row           (),
      .rcpl_dw            (),
      .rcpl_poison        (),
      .rcpl_data_credits  (),
      .rcpl_sent          (rcpl_sent),
      .ev_abort_valid     (),
      .ev_abort_header    (),
      .ev_abort_epoch     (),
      .head_epoch         (head_epoch),
      .idle               ()
  );

endmodule
