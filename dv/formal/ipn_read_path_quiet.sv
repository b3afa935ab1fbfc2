// One read path with the quiet window and the helper invariants that the read path proofs share

`include "ipn_defs.vh"

module ipn_read_path_quiet #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1,
    // 1 takes the invariants as given, because reads_quiet proves them for one copy
    parameter integer GIVEN = 0
) (
    // Starts the quiet window in the next cycle, which is then high from that cycle on
    input  wire quiet_in,
    output wire quiet,

    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             req_rst_n,
    input  wire                             cpl_rst_n,
    input  wire                             np_push_valid,
    input  wire [          `IPN_ADDR_W-1:0] np_push_addr,
    input  wire [           `IPN_LEN_W-1:0] np_push_length,
    input  wire [            `IPN_BE_W-1:0] np_push_first_be,
    input  wire [            `IPN_BE_W-1:0] np_push_last_be,
    input  wire [           `IPN_RID_W-1:0] np_push_requester_id,
    input  wire [           `IPN_TAG_W-1:0] np_push_tag,
    input  wire [            `IPN_TC_W-1:0] np_push_tc,
    input  wire [          `IPN_ATTR_W-1:0] np_push_attr,
    input  wire [           `IPN_SEQ_W-1:0] np_push_stamp,
    input  wire                             np_push_window,
    input  wire                             np_push_epoch,
    output wire                             np_release_valid,
    input  wire [           `IPN_SEQ_W-1:0] fwd_retire_count,
    input  wire [           `IPN_SEQ_W-1:0] fwd_arrival_count,
    input  wire [           `IPN_SEQ_W-1:0] ret_retire_count,
    input  wire [           `IPN_SEQ_W-1:0] ret_arrival_count,
    input  wire [          `IPN_MRRS_W-1:0] cpl_cfg_mrrs,
    input  wire                             cpl_cfg_bus_master_en,
    input  wire                             cpl_cfg_ext_tag_en,
    input  wire [           `IPN_BUS_W-1:0] cpl_cfg_bus,
    input  wire [        `IPN_DEVICE_W-1:0] cpl_cfg_device,
    input  wire [           `IPN_MPS_W-1:0] req_cfg_mps,
    input  wire                             containment,
    input  wire                             us_tick,
    input  wire [            `IPN_US_W-1:0] time_us,
    input  wire [            `IPN_US_W-1:0] cpl_timeout_us,
    output wire                             piece_valid,
    input  wire                             piece_ready,
    output wire [          `IPN_ADDR_W-1:0] piece_addr,
    output wire [           `IPN_LEN_W-1:0] piece_length,
    output wire [            `IPN_BE_W-1:0] piece_first_be,
    output wire [            `IPN_BE_W-1:0] piece_last_be,
    output wire [           `IPN_TAG_W-1:0] piece_tag,
    output wire [            `IPN_TC_W-1:0] piece_tc,
    output wire [          `IPN_ATTR_W-1:0] piece_attr,
    input  wire                             cpl_beat_valid,
    input  wire                             cpl_beat_sop,
    input  wire                             cpl_beat_eop,
    input  wire [          `IPN_DATA_W-1:0] cpl_beat_data,
    input  wire [            `IPN_BV_W-1:0] cpl_beat_byte_valid,
    input  wire                             cpl_valid,
    input  wire [           `IPN_HDR_W-1:0] cpl_header,
    input  wire                             cpl_poisoned,
    input  wire                             cpl_malformed,
    input  wire [           `IPN_SEQ_W-1:0] cpl_stamp,
    output wire                             rcpl_valid,
    input  wire                             rcpl_ready,
    output wire [    `IPN_CPL_STATUS_W-1:0] rcpl_status,
    output wire [          `IPN_BCNT_W-1:0] rcpl_byte_count,
    output wire [         `IPN_LADDR_W-1:0] rcpl_lower_addr,
    output wire [           `IPN_RID_W-1:0] rcpl_requester_id,
    output wire [           `IPN_TAG_W-1:0] rcpl_tag,
    output wire [            `IPN_TC_W-1:0] rcpl_tc,
    output wire [          `IPN_ATTR_W-1:0] rcpl_attr,
    output wire [      `IPN_RCPL_LEN_W-1:0] rcpl_length,
    output wire [      `IPN_CBUF_ROW_W-1:0] rcpl_row,
    output wire [       `IPN_DW_LANE_W-1:0] rcpl_dw,
    output wire                             rcpl_poison,
    output wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input  wire                             rcpl_sent,
    input  wire                             cbuf_rd_en,
    input  wire [      `IPN_CBUF_ROW_W-1:0] cbuf_rd_row,
    output wire [          `IPN_DATA_W-1:0] cbuf_rd_data,
    output wire                             ev_cpl_valid,
    output wire [      `IPN_ERR_TYPE_W-1:0] ev_cpl_err_type,
    output wire [        `IPN_REASON_W-1:0] ev_cpl_reason,
    output wire [           `IPN_HDR_W-1:0] ev_cpl_header,
    output wire                             ev_cpl_epoch,
    output wire                             ev_timeout_valid,
    output wire [           `IPN_HDR_W-1:0] ev_timeout_header,
    output wire                             ev_timeout_epoch,
    output wire                             ev_abort_valid,
    output wire [           `IPN_HDR_W-1:0] ev_abort_header,
    output wire                             ev_abort_epoch,
    output wire [         `IPN_WINDOWS-1:0] win_busy,
    output wire                             empty
);

  localparam integer Pieces = `IPN_PIECES;
  localparam integer IndexW = `IPN_PIECE_W;
  localparam integer CtxDepth = 8;

  ipn_read_path dut (.*);

  // The quiet window starts at a cycle of the solver's choosing at which the path reports
  // empty. No read is pushed from the cycle before it on, because empty reports that cycle.
  reg quiet_reg;
  reg quiet_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg       <= 1'b0;
      quiet_first_reg <= 1'b0;
    end else begin
      quiet_reg       <= quiet_reg | quiet_in;
      quiet_first_reg <= quiet_in & ~quiet_reg;
    end
  end

  always @* begin
    if (quiet_in || quiet_reg) assume (!np_push_valid);
    if (quiet_first_reg) assume (empty);
  end

  assign quiet = quiet_reg;

  wire [IndexW:0] tail_ptr = dut.u_tracker.tail_ptr;
  wire [IndexW:0] return_ptr = dut.u_tracker.return_ptr;
  wire [IndexW:0] retire_ptr = dut.u_tracker.retire_ptr;
  wire [IndexW:0] ring_count = tail_ptr - retire_ptr;
  wire [Pieces-1:0] waiting = dut.u_tracker.u_table.waiting_reg;
  wire [Pieces-1:0] tag_held = dut.u_tracker.u_table.tag_held_reg;
  wire [2:0] ctx_head = dut.u_tracker.u_intake.ctx_head_reg;

  // The plan's outcomes exclude each other
  wire [4:0] plan_steps = {
    dut.u_return.plan_quiet_close_reg,
    dut.u_return.plan_abort_dead_reg,
    dut.u_return.plan_data_reg,
    dut.u_return.plan_plain_close_reg,
    dut.u_return.plan_failure_reg
  };

  // Helper invariants
  reg ring_ok;
  reg outside_ok;
  reg offered_ok;
  reg return_ok;
  reg contexts_ok;
  reg [IndexW-1:0] piece;
  reg [IndexW:0] offset;
  integer s;
  integer c;

  always @* begin
    ring_ok = (ring_count <= Pieces) && (dut.u_tracker.free_pieces == Pieces - ring_count) &&
        (return_ptr - retire_ptr <= ring_count) && ((waiting & ~tag_held) == 0) &&
        (!dut.u_tracker.ring_empty_reg || (retire_ptr == tail_ptr));

    // No slot outside the ring holds a tag
    outside_ok = 1'b1;
    for (s = 0; s < Pieces; s = s + 1) begin
      offset = s - retire_ptr;
      if ((offset[IndexW-1:0] >= ring_count) && tag_held[s]) outside_ok = 1'b0;
    end

    // A piece held at the arbiter keeps the ring slot it was offered with
    offered_ok = !dut.u_splitter.offered_reg || (dut.u_splitter.free_pieces != 0);

    // The return engine plans and offers only at a piece in the ring
    return_ok = ((return_ptr != tail_ptr) ||
                 !(dut.u_return.plan_reg || dut.u_return.offer_reg ||
                   (dut.u_tracker.head_present_reg && dut.u_tracker.head_sync))) &&
        ((plan_steps & (plan_steps - 5'd1)) == 5'd0);

    // A live context in the list belongs to a waiting piece with its tag
    contexts_ok = (dut.u_tracker.u_intake.head_valid_reg ==
                   dut.u_tracker.u_intake.ctx_valid_reg[ctx_head]) &&
        (dut.u_tracker.u_intake.head_onehot_reg == (8'd1 << ctx_head));
    for (c = 0; c < CtxDepth; c = c + 1) begin
      piece = dut.u_tracker.u_intake.ctx_piece_reg[c];
      if (dut.u_tracker.u_intake.ctx_valid_reg[c] && dut.u_tracker.u_intake.ctx_live_reg[c] &&
          (!waiting[piece] ||
           (dut.u_tracker.u_table.tag_reg[piece] != dut.u_tracker.u_intake.ctx_tag_reg[c]))) begin
        contexts_ok = 1'b0;
      end
    end
  end

  // Every unit idle, with no piece in the ring and no tag held
  wire quiet_state = (dut.u_np_queue.stored_count_reg == 0) && !dut.u_np_queue.head_valid_reg &&
      !dut.u_splitter.offer_valid_reg && !dut.u_splitter.release_reg &&
      (tail_ptr == retire_ptr) && (return_ptr == retire_ptr) && (tag_held == 0) &&
      dut.u_tracker.ring_empty_reg && !dut.u_tracker.head_present_reg &&
      !dut.u_tracker.u_timeout.timeout_reg &&
      !dut.u_return.offer_reg && !dut.u_return.plan_reg && !dut.u_return.abort_reg;

  wire invariants = ring_ok && outside_ok && offered_ok && return_ok && contexts_ok &&
      (!quiet || quiet_state);

  always @(posedge clk) begin
    if (rst_n && (INVARIANTS != 0) && (GIVEN == 0)) begin
      a_inv_ring : assert (ring_ok);
      a_inv_outside : assert (outside_ok);
      a_inv_offered : assert (offered_ok);
      a_inv_return : assert (return_ok);
      a_inv_contexts : assert (contexts_ok);
      if (quiet) a_inv_quiet : assert (quiet_state);
    end
    if (rst_n && (INVARIANTS != 0) && (GIVEN != 0)) begin
      assume (invariants);
    end
  end

endmodule
