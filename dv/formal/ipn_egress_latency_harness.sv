// Egress builder: the start beat of a read piece leaves within BOUND cycles with TX ready
// high, counted from the cycle after the arbiter takes it

`include "ipn_defs.vh"

module ipn_egress_latency_harness #(
    parameter integer BOUND = 8,
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    // Follow the read piece taken in this cycle
    input wire follow,

    // Every input of the builder is free, within what the arbiter sends
    input wire                                    flush,
    input wire                                    cmd_valid,
    input wire                                    cmd_posted,
    input wire [                  `IPN_HDR_W-1:0] cmd_header,
    input wire                                    cmd_header_4dw,
    input wire [             `IPN_RCPL_LEN_W-1:0] cmd_length,
    input wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw,
    input wire [                            63:0] cmd_data,
    input wire                                    cmd_last_piece,
    input wire [       `IPN_RCPL_DATA_CRED_W-1:0] cmd_data_credits,
    input wire                                    cmd_return,
    input wire                                    cmd_poison,
    input wire [             `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row,
    input wire [              `IPN_DW_LANE_W-1:0] cmd_cbuf_dw,
    input wire                                    discard_req,
    input wire [                 `IPN_DATA_W-1:0] pay_rd_data,
    input wire [                 `IPN_DATA_W-1:0] cbuf_rd_data,
    input wire                                    m_tx_ready
);

  localparam reg [`IPN_RCPL_LEN_W-1:0] MaxPayloadDw = `IPN_MAX_PAYLOAD_DW;
  localparam integer CountWidth = 5;

  // A read piece is an MRd: Fmt without data and Type 0 in bits 31:24 of its header
  function automatic is_read(input reg [7:0] fmt_type);
    begin
      is_read = (fmt_type[7:6] == 2'b00) && (fmt_type[4:0] == `IPN_TYPE_MEM);
    end
  endfunction

  // Reset: held in the first cycle only, the port reset free after it
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // Commands as the arbiter forms them
  // Posted pieces are cut at an MPS of at most 256 bytes, returned completions at the
  // requester's, and a read piece carries no payload. No posted piece is granted during a
  // flush.
  wire cmd_read = is_read(cmd_header[31:24]);

  always @* begin
    if (cmd_valid) begin
      assume (cmd_length <= MaxPayloadDw);
      assume (!(cmd_posted && cmd_return));
      if (cmd_posted) begin
        assume ((cmd_length != 0) && !flush);
      end
      if (cmd_read) begin
        assume (!cmd_posted && !cmd_return && (cmd_length == 0));
      end
    end
  end

  // Outputs of the builder, which connects by name
  wire                           cmd_ready;
  wire                           idle;
  wire                           posted_idle;
  wire                           refund_valid;
  wire [                    1:0] refund_ph;
  wire [`IPN_RCPL_DATA_CRED_W:0] refund_pd;
  wire                           pay_rd_en;
  wire [      `IPN_PQ_ROW_W-1:0] pay_rd_row;
  wire                           head_retire;
  wire                           head_discard;
  wire                           head_started;
  wire                           bme_discard;
  wire                           cbuf_rd_en;
  wire [    `IPN_CBUF_ROW_W-1:0] cbuf_rd_row;
  wire                           rcpl_sent;
  wire [        `IPN_DATA_W-1:0] m_tx_data;
  wire                           m_tx_valid;
  wire                           m_tx_sop;
  wire                           m_tx_eop;
  wire [          `IPN_BV_W-1:0] m_tx_byte_valid;
  wire                           m_tx_poison;

  ipn_tx_builder dut (.*);

  // Read pieces in and start beats of read pieces out
  wire take = cmd_valid && cmd_ready && cmd_read;
  wire leave = m_tx_valid && m_tx_ready && m_tx_sop && is_read(m_tx_data[31:24]);

  // Pieces taken whose start beat has not left, and the followed one: how many of those
  // are ahead of it, and the cycles with TX ready high in which it has not left
  reg  [           1:0] open_reg;
  reg                   follow_reg;
  reg  [           1:0] ahead_reg;
  reg  [CountWidth-1:0] waited_reg;
  wire                  follow_start = take && follow && !follow_reg;
  wire                  follow_leaves = follow_reg && leave && (ahead_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg   <= 2'd0;
      follow_reg <= 1'b0;
      ahead_reg  <= 2'd0;
      waited_reg <= {CountWidth{1'b0}};
    end else begin
      open_reg <= open_reg + {1'b0, take} - {1'b0, leave};
      if (follow_start) begin
        follow_reg <= 1'b1;
        ahead_reg  <= open_reg - {1'b0, leave};
        waited_reg <= {CountWidth{1'b0}};
      end else if (follow_leaves) begin
        follow_reg <= 1'b0;
      end else if (follow_reg) begin
        ahead_reg  <= ahead_reg - {1'b0, leave};
        waited_reg <= waited_reg + {{(CountWidth - 1) {1'b0}}, m_tx_ready};
      end
    end
  end

  always @(posedge clk) begin
    if (started_reg && follow_reg) begin
      a_start_bound : assert (waited_reg < BOUND);
    end
  end

  // Helper invariants
  // The builder's state: slot 0 holds the TLP being sent and slot 1 the next, and the
  // output register the beat on the TX stream
  localparam integer RowWidth = (`IPN_CBUF_ROW_W > `IPN_PQ_ROW_W) ? `IPN_CBUF_ROW_W : `IPN_PQ_ROW_W;
  localparam integer FieldReturn = 3;
  localparam integer FieldLength = 6;
  localparam integer FieldShift = FieldLength + `IPN_RCPL_LEN_W + RowWidth + 3;
  localparam integer FieldHeader = FieldShift + `IPN_DW_LANE_W + `IPN_RCPL_DATA_CRED_W + 64;
  localparam integer HeaderType = FieldHeader + 24;

  // Rows a command fetches, as the builder counts them when it takes the command
  function automatic [2:0] rows_of(input reg fetch, input reg [`IPN_DW_LANE_W-1:0] shift,
                                   input reg [`IPN_RCPL_LEN_W-1:0] length);
    reg [`IPN_RCPL_LEN_W-1:0] span;
    begin
      span = {{(`IPN_RCPL_LEN_W - `IPN_DW_LANE_W) {1'b0}}, shift} + length - 1'b1;
      rows_of = fetch ? (span[`IPN_RCPL_LEN_W-1:`IPN_DW_LANE_W] + 3'd1) : 3'd0;
    end
  endfunction

  wire                       s1_return = dut.slot1_reg[FieldReturn];
  wire [`IPN_RCPL_LEN_W-1:0] s1_length = dut.slot1_reg[FieldLength+:`IPN_RCPL_LEN_W];
  wire [ `IPN_DW_LANE_W-1:0] s1_shift = dut.slot1_reg[FieldShift+:`IPN_DW_LANE_W];

  wire out_read = dut.out_valid_reg && dut.out_sop_reg && is_read(dut.out_data_reg[31:24]);
  wire slot0_read = dut.slot0_valid_reg && is_read(dut.s0_header[31:24]);
  wire slot1_read = dut.slot1_valid_reg && is_read(dut.slot1_reg[HeaderType+:8]);
  wire [1:0] reads_held = {1'b0, out_read} + {1'b0, slot0_read} + {1'b0, slot1_read};

  // Rows that slot 0 has taken from its FIFO: the preload, then one per beat while rows
  // are left
  wire [2:0] pop_rows0 = (dut.s0_rows > {2'd0, dut.preload_needed}) ?
      dut.s0_rows - {2'd0, dut.preload_needed} : 3'd0;
  wire [2:0] popped0 = {2'd0, dut.preloaded_reg} +
      ((dut.beat_reg < pop_rows0) ? dut.beat_reg : pop_rows0);
  wire [2:0] held0 = dut.slot0_fetched_reg - popped0;
  wire posted0 = dut.slot0_valid_reg && dut.s0_posted && !dut.slot0_poison_reg;
  wire cbuf0 = dut.slot0_valid_reg && dut.s0_cbuf;
  wire posted1 = dut.slot1_valid_reg && dut.s1_posted;
  wire cbuf1 = dut.slot1_valid_reg && dut.s1_cbuf;

  // Where the followed piece is
  wire in_out = follow_reg && out_read && (ahead_reg == 2'd0);
  wire in_slot0 = follow_reg && slot0_read && (ahead_reg == {1'b0, out_read});
  wire in_slot1 = follow_reg && slot1_read && (ahead_reg == {1'b0, out_read} + {1'b0, slot0_read});

  // TX ready cycles that slot 0 may still take before it is done
  wire [CountWidth-1:0] slot0_left = {{(CountWidth - 3) {1'b0}}, dut.beats - dut.beat_reg} +
      {{(CountWidth - 1) {1'b0}}, dut.preload_needed && !dut.preloaded_reg};

  always @(posedge clk) begin
    if (INVARIANTS != 0 && started_reg) begin
      // Pieces held
      assert (open_reg == reads_held);
      assert (!slot0_read || (!dut.s0_posted && !dut.s0_return && (dut.s0_length == 0)));
      assert (!slot1_read || (!dut.s1_posted && !s1_return && (s1_length == 0)));

      // Slots
      assert (!dut.slot1_valid_reg || dut.slot0_valid_reg);
      assert (!dut.slot0_valid_reg || (dut.s0_length <= MaxPayloadDw));
      assert (!dut.slot1_valid_reg || (s1_length <= MaxPayloadDw));
      assert (!dut.slot0_valid_reg || !(dut.s0_posted && dut.s0_return));
      assert (!dut.slot1_valid_reg || !(dut.s1_posted && s1_return));
      assert (!dut.slot0_valid_reg || (dut.s0_cbuf == (dut.s0_return && (dut.s0_length != 0))));
      assert (!dut.slot1_valid_reg || (dut.s1_cbuf == (s1_return && (s1_length != 0))));
      assert (!dut.slot0_valid_reg || (dut.s0_rows ==
          rows_of(dut.s0_posted || dut.s0_cbuf, dut.s0_shift, dut.s0_length)));
      assert (!dut.slot1_valid_reg || (dut.s1_rows ==
          rows_of(dut.s1_posted || dut.s1_cbuf, s1_shift, s1_length)));
      assert (!dut.slot0_valid_reg || (dut.beat_reg < dut.beats));
      assert (!dut.slot0_valid_reg || (dut.slot0_started_reg == (dut.beat_reg != 3'd0)));
      assert (!dut.slot0_poison_reg || (dut.slot0_valid_reg && dut.s0_posted &&
          dut.slot0_started_reg));
      assert (!dut.slot0_valid_reg || dut.slot0_poison_reg ||
          (dut.preloaded_reg ? dut.preload_needed : (dut.beat_reg == 3'd0) || !dut.preload_needed));

      // Rows fetched and not yet taken
      assert (!dut.slot0_valid_reg || (dut.slot0_fetched_reg <= dut.s0_rows));
      assert (!dut.slot1_valid_reg || (dut.slot1_fetched_reg <= dut.s1_rows));
      assert (!(posted0 || cbuf0) || (popped0 <= dut.slot0_fetched_reg));
      assert (!(posted0 && posted1 || cbuf0 && cbuf1) || (dut.slot1_fetched_reg == 3'd0) ||
          (dut.slot0_fetched_reg == dut.s0_rows));
      assert ({1'b0, dut.row_count_reg} + {3'd0, dut.row_inflight_reg} ==
          (posted0 ? {1'b0, held0} : 4'd0) + (posted1 ? {1'b0, dut.slot1_fetched_reg} : 4'd0));
      assert ({1'b0, dut.cbuf_count_reg} + {3'd0, dut.cbuf_inflight_reg} ==
          (cbuf0 ? {1'b0, held0} : 4'd0) + (cbuf1 ? {1'b0, dut.slot1_fetched_reg} : 4'd0));

      // The followed piece and the TX ready cycles it has left
      assert (!follow_reg || in_out || in_slot0 || in_slot1);
      assert (!in_slot0 || (waited_reg < BOUND - 1));
      assert (!in_slot1 || (waited_reg + slot0_left < BOUND - 1));
    end
  end

endmodule
