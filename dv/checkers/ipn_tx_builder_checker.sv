// Assertions of the egress TLP builder and its TX stream

`include "ipn_defs.vh"

module ipn_tx_builder_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   slot0_valid,
    input wire                   slot1_valid,
    input wire [            2:0] row_count,
    input wire                   row_inflight,
    input wire                   row_push,
    input wire                   row_pop,
    input wire [            2:0] cbuf_count,
    input wire                   cbuf_inflight,
    input wire                   cbuf_fetch0,
    input wire                   cbuf_fetch1,
    input wire                   cbuf_pop,
    input wire                   cbuf_ready,
    input wire                   cmd_valid,
    input wire                   cmd_ready,
    input wire                   cmd_return,
    input wire                   cmd_posted,
    input wire [            6:0] cmd_length,
    input wire [            7:0] cmd_fmt_type,
    input wire                   cbuf_rd_en,
    input wire                   rcpl_sent,
    input wire                   head_retire,
    input wire                   discard_req,
    input wire                   head_first_started,
    input wire                   head_last_started,
    input wire                   out_posted,
    input wire                   idle,
    input wire                   posted_idle,
    input wire                   refund_valid,
    input wire [`IPN_DATA_W-1:0] m_tx_data,
    input wire                   m_tx_valid,
    input wire                   m_tx_ready,
    input wire                   m_tx_sop,
    input wire                   m_tx_eop,
    input wire [  `IPN_BV_W-1:0] m_tx_byte_valid,
    input wire                   m_tx_poison
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // Cycles with TX ready high from the take of a read piece to its start beat
  localparam integer ReadStartBound = 8;

  // A read piece is an MRd: Fmt without data and Type 0
  function automatic is_read(input reg [7:0] fmt_type);
    begin
      is_read = (fmt_type[7:6] == 2'b00) && (fmt_type[4:0] == `IPN_TYPE_MEM);
    end
  endfunction

  reg in_packet_reg;

  // Returned completions taken from the arbiter and not yet reported sent
  reg [2:0] returns_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      returns_open_reg <= 3'd0;
    end else begin
      returns_open_reg <= returns_open_reg + {2'd0, cmd_valid && cmd_ready && cmd_return} -
          {2'd0, rcpl_sent};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg <= 1'b0;
    end else if (m_tx_valid && m_tx_ready) begin
      in_packet_reg <= !m_tx_eop;
    end
  end

  // Read pieces taken and not yet started on the TX stream, each with the count of TX
  // ready cycles that followed its take
  wire       read_taken = cmd_valid && cmd_ready && is_read(cmd_fmt_type);
  wire       read_started = m_tx_valid && m_tx_ready && m_tx_sop && is_read(m_tx_data[31:24]);
  reg  [7:0] ready_count_reg;
  reg  [7:0] read_stamp_reg      [0:3];
  reg  [1:0] read_head_reg;
  reg  [1:0] read_tail_reg;
  reg  [2:0] reads_open_reg;
  wire [7:0] read_waited = ready_count_reg - read_stamp_reg[read_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_count_reg <= 8'd0;
      read_head_reg   <= 2'd0;
      read_tail_reg   <= 2'd0;
      reads_open_reg  <= 3'd0;
    end else begin
      ready_count_reg <= ready_count_reg + {7'd0, m_tx_ready};
      if (read_taken) begin
        read_stamp_reg[read_tail_reg] <= ready_count_reg + {7'd0, m_tx_ready};
        read_tail_reg <= read_tail_reg + 2'd1;
      end
      if (read_started) begin
        read_head_reg <= read_head_reg + 2'd1;
      end
      reads_open_reg <= reads_open_reg + {2'd0, read_taken} - {2'd0, read_started};
    end
  end

  // Slots and row FIFO
  a_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) slot1_valid |-> slot0_valid);
  a_row_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ({1'b0, row_count} + {3'd0, row_inflight}) <= 4);
  a_row_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) row_pop |-> (row_count != 0));
  a_row_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> (row_count < 4) || row_pop);

  a_cbuf_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, cbuf_count} + {3'd0, cbuf_inflight}) <= 4);
  a_cbuf_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cbuf_pop |-> cbuf_ready);

  // With every held completion's rows read and none taken, the buffer stays unread, so
  // the one-way sender's buffer holds its read data whatever the receiver writes
  a_buffer_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cbuf_fetch0 && !cbuf_fetch1 && !(cmd_valid && cmd_return) |->
      !cbuf_rd_en ##1 !cbuf_fetch0 && !cbuf_fetch1 && !cbuf_inflight);

  // Returned completions: each one taken is reported sent exactly once, in order, and
  // the buffer is read only while some completion is open
  a_return_not_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_return |-> !cmd_posted && cmd_length <= 7'd64);
  a_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n) rcpl_sent |-> returns_open_reg != 0);
  a_sent_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot0_valid && !slot1_valid |-> returns_open_reg == {2'd0, rcpl_sent});
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) returns_open_reg <= 3'd3);
  a_cbuf_read_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_rd_en |-> (returns_open_reg != 0) || (cmd_valid && cmd_ready && cmd_return));

  // Commands as the arbiter cuts them, which the latency proof of read pieces assumes
  a_cmd_length :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_length <= 7'd64);
  a_posted_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_posted |-> !flush && (cmd_length != 7'd0));
  a_read_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && is_read(cmd_fmt_type) |-> !cmd_posted && !cmd_return && (cmd_length == 7'd0));

  // Read pieces: the start beat leaves by the eighth cycle with TX ready high after the
  // take, and only for a piece taken
  a_read_start_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_open_reg != 3'd0 |-> read_waited < ReadStartBound);
  a_read_started_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_started |-> reads_open_reg != 3'd0);
  a_reads_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_reg <= 3'd3);

  // Retirement
  a_no_retire_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !head_retire);
  a_discard_idle :
  assert property (@(posedge clk) disable iff (!rst_n) discard_req |-> idle);

  // Started writes. A write leaves the discard count of a reset when its first posted start
  // beat goes on offer, by retiring or by being marked started, and stays out until it retires.
  wire posted_offer = m_tx_valid && m_tx_sop && out_posted;

  a_start_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_offer && !$past(m_tx_valid && !m_tx_ready) |->
      head_first_started || $past(head_retire));
  a_first_mark_on_offer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(head_first_started) |-> posted_offer);
  a_last_mark_on_offer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(head_last_started) |-> posted_offer);
  a_last_mark_first :
  assert property (@(posedge clk) disable iff (!rst_n) head_last_started |-> head_first_started);
  a_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_first_started && !head_retire && !flush |=> head_first_started);

  // Nothing of a write is left once the builder reports it idle, so a flush then has
  // nothing to refund or poison
  a_posted_idle_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_idle && !(cmd_valid && cmd_ready && cmd_posted) |=> posted_idle);
  a_posted_idle_no_refund :
  assert property (@(posedge clk) disable iff (!rst_n) posted_idle |-> !refund_valid);
  a_posted_idle_retire :
  assert property (@(posedge clk) disable iff (!rst_n) posted_idle |-> !head_retire || discard_req);

  // TX stream
  a_tx_idle_in_reset : assert property (@(posedge clk) !rst_n |=> !m_tx_valid);
  a_tx_idle_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && !m_tx_valid |=> m_tx_valid || ($stable(m_tx_data) && $stable(m_tx_sop) &&
      $stable(m_tx_eop) && $stable(m_tx_byte_valid) && $stable(m_tx_poison)));
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && m_tx_valid && !m_tx_ready |=>
      m_tx_valid && $stable(m_tx_data) && $stable(m_tx_sop) &&
      $stable(m_tx_eop) && $stable(m_tx_byte_valid));
  a_poison_only_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && !m_tx_ready && m_tx_poison |=> m_tx_poison);
  a_tx_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && m_tx_ready && !m_tx_eop |=> m_tx_valid);
  a_sop_framing :
  assert property (@(posedge clk) disable iff (!rst_n) m_tx_valid |-> (m_tx_sop == !in_packet_reg));
  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && !m_tx_eop |-> &m_tx_byte_valid);
  a_contiguous_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && m_tx_eop |-> m_tx_byte_valid[0] &&
      (((m_tx_byte_valid + 64'd1) & m_tx_byte_valid) == 0));
  a_whole_dws :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid |-> (m_tx_byte_valid[3:0] == 4'hF));

endmodule

bind ipn_tx_builder ipn_tx_builder_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .slot0_valid    (slot0_valid_reg),
    .slot1_valid    (slot1_valid_reg),
    .row_count      (row_count_reg),
    .row_inflight   (row_inflight_reg),
    .row_push       (row_push),
    .row_pop        (row_pop),
    .cbuf_count     (cbuf_count_reg),
    .cbuf_inflight  (cbuf_inflight_reg),
    .cbuf_fetch0    (cbuf_fetch0),
    .cbuf_fetch1    (cbuf_fetch1),
    .cbuf_pop       (cbuf_pop),
    .cbuf_ready     (cbuf_ready),
    .cmd_valid      (cmd_valid),
    .cmd_ready      (cmd_ready),
    .cmd_return     (cmd_return),
    .cmd_posted     (cmd_posted),
    .cmd_length     (cmd_length),
    .cmd_fmt_type   (cmd_header[31:24]),
    .cbuf_rd_en     (cbuf_rd_en),
    .rcpl_sent      (rcpl_sent),
    .head_retire    (head_retire),
    .discard_req    (discard_req),
    .head_first_started(head_first_started_reg),
    .head_last_started(head_last_started_reg),
    .out_posted     (out_posted_reg),
    .idle           (idle),
    .posted_idle    (posted_idle),
    .refund_valid   (refund_valid),
    .m_tx_data      (m_tx_data),
    .m_tx_valid     (m_tx_valid),
    .m_tx_ready     (m_tx_ready),
    .m_tx_sop       (m_tx_sop),
    .m_tx_eop       (m_tx_eop),
    .m_tx_byte_valid(m_tx_byte_valid),
    .m_tx_poison    (m_tx_poison)
);
