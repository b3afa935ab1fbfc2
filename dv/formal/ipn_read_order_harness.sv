// Splitter proof: a read piece is offered only once every posted write its stamp counts
// has left the queue toward the completer

`include "ipn_defs.vh"

module ipn_read_order_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire cpl_rst_n,

    // Posted queue toward the completer
    input wire write_arrives,
    input wire write_retires,
    input wire queue_flush,

    // A read's arrival takes the queue's arrival count as its stamp
    input wire stamp_capture,

    input wire                    head_valid,
    input wire [ `IPN_ADDR_W-1:0] head_addr,
    input wire [  `IPN_LEN_W-1:0] head_length,
    input wire [   `IPN_BE_W-1:0] head_first_be,
    input wire [   `IPN_BE_W-1:0] head_last_be,
    input wire [  `IPN_RID_W-1:0] head_requester_id,
    input wire [  `IPN_TAG_W-1:0] head_tag,
    input wire [   `IPN_TC_W-1:0] head_tc,
    input wire [ `IPN_ATTR_W-1:0] head_attr,
    input wire                    head_window,
    input wire                    head_epoch,
    input wire [`IPN_WINDOWS-1:0] queued_window_busy,
    input wire [`IPN_NPQ_IDX_W:0] queued_count,
    input wire [ `IPN_MRRS_W-1:0] cpl_cfg_mrrs,
    input wire                    cpl_cfg_bus_master_en,
    input wire                    cpl_cfg_ext_tag_en,
    input wire                    containment,
    input wire                    piece_ready,
    input wire                    alloc_tag_valid,
    input wire [  `IPN_TAG_W-1:0] alloc_tag,
    input wire [`IPN_GRANULE_W:0] free_granules,
    input wire [  `IPN_PIECE_W:0] free_pieces,
    input wire                    short_room,
    input wire                    end_valid,
    input wire [`IPN_REQ_SERIAL_W-1:0] end_serial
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

  // The request in the piece stage keeps what its stamp counted when it was taken. The
  // stage loads the head's fields whenever it moves on, also while the queue is empty.
  wire head_pop;
  wire stage_load = dut.advance && dut.from_head;
  wire piece_valid;
  reg [SeqW-1:0] request_ahead_reg;
  wire [SeqW-1:0] ahead_now = queue_flush ? 0 : (ahead_reg != 0 && retired_one) ?
      ahead_reg - 1'b1 : ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_ahead_reg <= 0;
    end else if (stage_load) begin
      request_ahead_reg <= ahead_now;
    end else if (queue_flush) begin
      request_ahead_reg <= 0;
    end else if (retired_one && (request_ahead_reg != 0)) begin
      request_ahead_reg <= request_ahead_reg - 1'b1;
    end
  end

  // Helper invariants: the writes counted are still queued, the stage holds the stamp of
  // the request taken, and the registered counts are one cycle old
  reg past_valid_reg;
  always @(posedge clk) begin
    past_valid_reg <= rst_n;
  end

  wire queue_ok = (queued <= Entries) && (ahead_reg <= queued) &&
      (ahead_reg == 0 || (stamp_reg - retire_count == ahead_reg));
  wire request_ok = (request_ahead_reg <= queued) &&
      (request_ahead_reg == 0 || (dut.stamp_reg - retire_count == request_ahead_reg));
  wire [SeqW-1:0] arrived_since = arrival_count - dut.arrival_reg;
  wire [SeqW-1:0] retired_since = retire_count - dut.retire_reg;
  wire [SeqW-1:0] queued_since = arrival_count - dut.retire_reg;
  wire [SeqW-1:0] queued_before = dut.arrival_reg - dut.retire_reg;
  wire past_ok = !past_valid_reg || ((arrived_since <= 1) && (retired_since <= queued_since) &&
      (queued_before <= Entries));
  wire stamp_ok = !dut.stamp_ok_reg || request_ahead_reg == 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (queue_ok);
        assert (request_ok);
        assert (past_ok);
        assert (stamp_ok);
      end
      if (piece_valid) begin
        a_read_behind_writes : assert (request_ahead_reg == 0);
      end
    end
  end

  ipn_splitter dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_rst_n            (req_rst_n),
      .cpl_rst_n            (cpl_rst_n),
      .head_valid           (head_valid),
      .head_addr            (head_addr),
      .head_length          (head_length),
      .head_first_be        (head_first_be),
      .head_last_be         (head_last_be),
      .head_requester_id    (head_requester_id),
      .head_tag             (head_tag),
      .head_tc              (head_tc),
      .head_attr            (head_attr),
      .head_stamp           (stamp_reg),
      .head_window          (head_window),
      .head_epoch           (head_epoch),
      .head_pop             (head_pop),
      .queued_window_busy   (queued_window_busy),
      .queued_count         (queued_count),
      .fwd_retire_count     (retire_count),
      .fwd_arrival_count    (arrival_count),
      .cpl_cfg_mrrs         (cpl_cfg_mrrs),
      .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
      .cpl_cfg_ext_tag_en   (cpl_cfg_ext_tag_en),
      .containment          (containment),
      .piece_valid          (piece_valid),
      .piece_ready          (piece_ready),
      .piece_addr           (),
      .piece_length         (),
      .piece_first_be       (),
      .piece_last_be        (),
      .piece_tag            (),
      .piece_tc             (),
      .piece_attr           (),
      .alloc_tag_valid      (alloc_tag_valid),
      .alloc_tag            (alloc_tag),
      .free_granules        (free_granules),
      .free_pieces          (free_pieces),
      .short_room           (short_room),
      .alloc_ext_tag        (),
      .alloc_valid          (),
      .alloc_dead           (),
      .alloc_addr           (),
      .alloc_length         (),
      .alloc_first_be       (),
      .alloc_last_be        (),
      .alloc_bytes          (),
      .alloc_granules       (),
      .alloc_remaining      (),
      .alloc_first          (),
      .alloc_last           (),
      .alloc_serial         (),
      .alloc_requester_id   (),
      .alloc_orig_tag       (),
      .alloc_tc             (),
      .alloc_attr           (),
      .alloc_window         (),
      .alloc_epoch          (),
      .end_valid            (end_valid),
      .end_serial           (end_serial),
      .np_release_valid     (),
      .queue_window_busy    (),
      .queue_empty          ()
  );

endmodule
