// Tracker proof: every issued piece ends once, and completions commit only to live pieces

`include "ipn_defs.vh"

module ipn_tracker_harness #(
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire cpl_rst_n,
    input wire containment,

    input wire [    `IPN_US_W-1:0] time_us,
    input wire [    `IPN_US_W-1:0] cpl_timeout_us,
    input wire [   `IPN_BUS_W-1:0] cpl_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cpl_cfg_device,
    input wire                     alloc_ext_tag,

    input wire                                 alloc_valid,
    input wire                                 alloc_dead,
    input wire [              `IPN_ADDR_W-1:0] alloc_addr,
    input wire [               `IPN_LEN_W-1:0] alloc_length,
    input wire [                `IPN_BE_W-1:0] alloc_first_be,
    input wire [                `IPN_BE_W-1:0] alloc_last_be,
    input wire [         `IPN_REQ_BYTES_W-1:0] alloc_bytes,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    input wire [         `IPN_REQ_BYTES_W-1:0] alloc_remaining,
    input wire                                 alloc_first,
    input wire                                 alloc_last,
    input wire [        `IPN_REQ_SERIAL_W-1:0] alloc_serial,
    input wire                                 alloc_window,
    input wire                                 alloc_epoch,

    input wire                   cpl_beat_valid,
    input wire                   cpl_beat_sop,
    input wire                   cpl_beat_eop,
    input wire [`IPN_DATA_W-1:0] cpl_beat_data,
    input wire                   cpl_valid,
    input wire [ `IPN_HDR_W-1:0] cpl_header,
    input wire                   cpl_poisoned,
    input wire                   cpl_malformed,
    input wire [ `IPN_SEQ_W-1:0] cpl_stamp,

    input wire                         close_valid,
    input wire [`IPN_RCPL_COUNT_W-1:0] close_mark,
    input wire [`IPN_RCPL_COUNT_W-1:0] sent_count
);

  localparam integer Pieces = `IPN_PIECES;
  localparam integer IndexW = `IPN_PIECE_W;
  localparam integer CountW = 4;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire alloc_tag_valid;
  wire [`IPN_TAG_W-1:0] alloc_tag;
  wire [`IPN_GRANULE_W:0] free_granules;
  wire [IndexW:0] free_pieces;
  wire alloc_piece = alloc_valid & ~alloc_dead;

  // Splitter: issues into a free slot, a live piece with a tag and its granules free
  always @* begin
    if (alloc_valid) assume (free_pieces != 0);
    if (alloc_piece) begin
      assume (alloc_tag_valid);
      assume (alloc_granules <= free_granules);
    end
    if (alloc_valid && alloc_dead) assume (alloc_granules == 0);
  end

  // Return engine: closes only issued pieces
  always @* begin
    if (close_valid) assume (dut.return_ptr != dut.tail_ptr);
  end

  // Completer port as the parser delivers it: beats framed from a start to an end beat, and
  // one record per completion, in order, never before its end beat. A port in reset sends
  // nothing, and the records of completions cut by the reset never come.
  reg in_packet_reg;
  reg [CountW-1:0] unrecorded_reg;
  wire packet_end = cpl_beat_valid & cpl_beat_eop;
  wire [CountW-1:0] recordable = unrecorded_reg + {{(CountW - 1) {1'b0}}, packet_end};

  always @* begin
    if (!cpl_rst_n) assume (!cpl_beat_valid && !cpl_valid);
    if (cpl_beat_valid) assume (cpl_beat_sop == !in_packet_reg);
    if (cpl_valid) assume (recordable != 0);
    assume (unrecorded_reg < 4);
  end

  always @(posedge clk) begin
    if (!rst_n || !cpl_rst_n) begin
      in_packet_reg  <= 1'b0;
      unrecorded_reg <= 0;
    end else begin
      if (cpl_beat_valid) in_packet_reg <= !cpl_beat_eop;
      unrecorded_reg <= recordable - {{(CountW - 1) {1'b0}}, cpl_valid};
    end
  end

  // Ghost of issued pieces: live from the issue to the outcome, with the tag it was issued with
  reg [Pieces-1:0] live_reg;
  reg [`IPN_TAG_W-1:0] tag_reg[0:Pieces-1];
  wire [IndexW-1:0] tail_index = dut.tail_ptr[IndexW-1:0];
  wire [IndexW-1:0] retire_index = dut.retire_ptr[IndexW-1:0];
  wire commit_ok = dut.commit_valid & dut.commit_pass;

  reg [Pieces-1:0] completed;
  reg [Pieces-1:0] timed_out;
  reg [Pieces-1:0] flushed;
  reg [Pieces-1:0] outcome;
  reg several;
  reg stray;
  integer s;

  always @* begin
    several = 1'b0;
    stray = 1'b0;
    for (s = 0; s < Pieces; s = s + 1) begin
      completed[s] = commit_ok & dut.commit_free & dut.commit_onehot[s];
      timed_out[s] = dut.walk_timeout & (dut.walk_index == s);
      flushed[s] = dut.u_table.flush_now[s];
      outcome[s] = completed[s] | timed_out[s] | flushed[s];
      if ((completed[s] & timed_out[s]) | (completed[s] & flushed[s]) |
          (timed_out[s] & flushed[s])) begin
        several = 1'b1;
      end
      if (outcome[s] & ~live_reg[s]) stray = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 0;
    end else begin
      live_reg <= live_reg & ~outcome;
      if (alloc_piece) live_reg[tail_index] <= 1'b1;
    end
    if (alloc_piece) tag_reg[tail_index] <= alloc_tag;
  end

  // Helper invariants: the ghost follows the piece table, the intake's head copies and live
  // bits follow its context list, and ring slots outside the ring hold no waiting piece
  localparam integer CtxDepth = 8;
  wire [Pieces-1:0] waiting = dut.u_table.waiting_reg;
  wire [IndexW:0] ring_count = dut.tail_ptr - dut.retire_ptr;
  wire [2:0] ctx_head = dut.u_intake.ctx_head_reg;
  reg tables_ok;
  reg contexts_ok;
  reg ring_ok;
  reg [2:0] age;
  reg [IndexW-1:0] piece;
  reg [IndexW:0] offset;
  integer c;

  always @* begin
    tables_ok = (live_reg == waiting) && ((waiting & ~dut.u_table.tag_held_reg) == 0);
    for (s = 0; s < Pieces; s = s + 1) begin
      if (live_reg[s] && (tag_reg[s] != dut.u_table.tag_reg[s])) tables_ok = 1'b0;
    end
    contexts_ok = (dut.u_intake.head_valid_reg == dut.u_intake.ctx_valid_reg[ctx_head]) &&
        (dut.u_intake.head_onehot_reg == (8'd1 << ctx_head)) &&
        (dut.commit_onehot == ({{(Pieces - 1) {1'b0}}, 1'b1} << dut.commit_piece)) &&
        (dut.u_intake.rec_waiting_reg == (dut.u_intake.rec_count_reg != 0));
    if (dut.u_intake.ctx_valid_reg[ctx_head] &&
        ((dut.u_intake.head_piece_reg != dut.u_intake.ctx_piece_reg[ctx_head]) ||
         (dut.u_intake.head_tag_reg != dut.u_intake.ctx_tag_reg[ctx_head]) ||
         (dut.u_intake.head_data_reg != dut.u_intake.ctx_data_reg[ctx_head]) ||
         (dut.u_intake.head_final_reg != dut.u_intake.ctx_final_reg[ctx_head]))) begin
      contexts_ok = 1'b0;
    end
    for (c = 0; c < CtxDepth; c = c + 1) begin
      age = c[2:0] - ctx_head;
      piece = dut.u_intake.ctx_piece_reg[c];
      if (dut.u_intake.ctx_recorded_reg[c] != ({1'b0, age} < dut.u_intake.rec_count_reg)) begin
        contexts_ok = 1'b0;
      end
      if (dut.u_intake.ctx_valid_reg[c] && dut.u_intake.ctx_live_reg[c] &&
          (!waiting[piece] || (dut.u_table.tag_reg[piece] != dut.u_intake.ctx_tag_reg[c]))) begin
        contexts_ok = 1'b0;
      end
    end
    ring_ok = (ring_count <= Pieces) && (dut.free_pieces == Pieces - ring_count) &&
        (dut.return_ptr - dut.retire_ptr <= ring_count);
    for (s = 0; s < Pieces; s = s + 1) begin
      offset = s - dut.retire_ptr;
      if ((offset[IndexW-1:0] >= ring_count) && waiting[s]) ring_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && (INVARIANTS != 0)) begin
      assert (tables_ok);
      assert (contexts_ok);
      assert (ring_ok);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // One outcome per issued piece: never two at once, never one after another, and one
      // before its slot retires
      a_one_outcome : assert (!several && !stray);
      if (dut.retire) begin
        a_outcome_before_retire : assert (!live_reg[retire_index]);
      end
      if (alloc_valid) begin
        a_issue_into_ended : assert (!live_reg[tail_index]);
      end
      // A completion commits only to a live piece that holds its tag
      if (commit_ok) begin
        a_commit_live_piece : assert (live_reg[dut.commit_piece] &&
                                      (tag_reg[dut.commit_piece] == dut.commit_tag));
      end
    end
  end

  ipn_tracker dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_rst_n          (req_rst_n),
      .cpl_rst_n          (cpl_rst_n),
      .containment        (containment),
      .time_us            (time_us),
      .cpl_timeout_us     (cpl_timeout_us),
      .cpl_cfg_bus        (cpl_cfg_bus),
      .cpl_cfg_device     (cpl_cfg_device),
      .alloc_tag_valid    (alloc_tag_valid),
      .alloc_tag          (alloc_tag),
      .free_granules      (free_granules),
      .free_pieces        (free_pieces),
      .short_room         (),
      .alloc_ext_tag      (alloc_ext_tag),
      .alloc_valid        (alloc_valid),
      .alloc_dead         (alloc_dead),
      .alloc_addr         (alloc_addr),
      .alloc_length       (alloc_length),
      .alloc_first_be     (alloc_first_be),
      .alloc_last_be      (alloc_last_be),
      .alloc_bytes        (alloc_bytes),
      .alloc_granules     (alloc_granules),
      .alloc_remaining    (alloc_remaining),
      .alloc_first        (alloc_first),
      .alloc_last         (alloc_last),
      .alloc_serial       (alloc_serial),
      .alloc_requester_id ({`IPN_RID_W{1'b0}}),
      .alloc_orig_tag     ({`IPN_TAG_W{1'b0}}),
      .alloc_tc           ({`IPN_TC_W{1'b0}}),
      .alloc_attr         ({`IPN_ATTR_W{1'b0}}),
      .alloc_window       (alloc_window),
      .alloc_epoch        (alloc_epoch),
      .end_valid          (),
      .end_serial         (),
      .cpl_beat_valid     (cpl_beat_valid),
      .cpl_beat_sop       (cpl_beat_sop),
      .cpl_beat_eop       (cpl_beat_eop),
      .cpl_beat_data      (cpl_beat_data),
      .cpl_valid          (cpl_valid),
      .cpl_header         (cpl_header),
      .cpl_poisoned       (cpl_poisoned),
      .cpl_malformed      (cpl_malformed),
      .cpl_stamp          (cpl_stamp),
      .cbuf_rd_en         (1'b0),
      .cbuf_rd_row        ({`IPN_CBUF_ROW_W{1'b0}}),
      .cbuf_rd_data       (),
      .head_sync          (),
      .head_present       (),
      .head_granule       (),
      .head_addr_dw       (),
      .head_first_byte    (),
      .head_length        (),
      .head_bytes         (),
      .head_received      (),
      .head_waiting       (),
      .head_complete      (),
      .head_tag_held      (),
      .head_status        (),
      .head_ended         (),
      .head_request_status(),
      .head_orphan        (),
      .head_serial        (),
      .head_stamp         (),
      .head_poison        (),
      .head_poison_lo     (),
      .head_poison_hi     (),
      .head_requester_id  (),
      .head_orig_tag      (),
      .head_tc            (),
      .head_attr          (),
      .head_remaining     (),
      .head_first         (),
      .head_last          (),
      .head_dead          (),
      .head_epoch         (),
      .close_valid        (close_valid),
      .close_mark         (close_mark),
      .sent_count         (sent_count),
      .ev_cpl_valid       (),
      .ev_cpl_err_type    (),
      .ev_cpl_reason      (),
      .ev_cpl_header      (),
      .ev_cpl_epoch       (),
      .ev_timeout_valid   (),
      .ev_timeout_header  (),
      .ev_timeout_epoch   (),
      .piece_window_busy  (),
      .ring_empty         ()
  );

endmodule
