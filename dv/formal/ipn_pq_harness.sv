// Posted queue proofs: order, record integrity, flush accounting, head progress, skip markers,
// register records and the walk after an egress reset

`include "ipn_defs.vh"

module ipn_pq_harness #(
    // 1: the egress takes every forwarded head at once and no port is reset
    parameter integer PROGRESS = 0,
    // Cycles from a written oldest record to its retirement, with an egress that is always ready
    parameter integer HEAD_BOUND = 2,
    // 1: from a cycle with no write or ring queued on, only skip markers are written
    parameter integer SKIP_ONLY = 0,
    // 1: from a cycle with no register record pending on, no register record is written
    parameter integer NO_REGISTER = 0,
    // 1: every register write follows the order of its records, through the walk after an
    // egress reset (a bounded check)
    parameter integer WALK = 0,
    // Register records the order model holds at most
    parameter integer MODEL_DEPTH = 8,
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire ingress_rst_n,
    input wire egress_rst_n,

    input wire                            alloc_valid,
    input wire [     `IPN_MAX_ROWS_W-1:0] alloc_rows,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits,

    input wire                        rec_wr_valid,
    input wire [`IPN_PREC_KIND_W-1:0] rec_wr_kind,
    input wire [     `IPN_ADDR_W-1:0] rec_wr_addr,
    input wire [      `IPN_LEN_W-1:0] rec_wr_length,
    input wire [       `IPN_BE_W-1:0] rec_wr_first_be,
    input wire [       `IPN_BE_W-1:0] rec_wr_last_be,
    input wire [       `IPN_TC_W-1:0] rec_wr_tc,
    input wire [     `IPN_ATTR_W-1:0] rec_wr_attr,
    input wire [`IPN_BAR0_OFFSET_W-3:0] rec_wr_offset,

    input wire head_retire_in,
    input wire head_discard_in,
    input wire head_started_in,
    input wire [`IPN_SEQ_W-1:0] watch_seq_in,
    input wire live_in
);

  localparam integer Entries = `IPN_PQ_ENTRIES;
  localparam integer EntryW = `IPN_PQ_ENTRY_W;
  localparam integer SeqW = `IPN_SEQ_W;
  localparam integer OffsetW = `IPN_BAR0_OFFSET_W - 2;
  localparam integer RecW = OffsetW + `IPN_ADDR_W + `IPN_LEN_W + 2 * `IPN_BE_W + `IPN_TC_W +
      `IPN_ATTR_W;
  // Records allocated but not yet written, at most. The translator writes a record at most
  // eight cycles after its end beat, so at full size fewer than ten are unwritten, well below
  // the 64 entries, and no entry is allocated again before its record is written. The
  // reduced queue keeps that premise with fewer than its 4 entries. The posted queue's
  // checker asserts it in simulation (a_record_in_time).
  localparam integer MaxUnwritten = Entries - 1;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Symbolic arrival number whose record is followed, taken once and kept
  reg [SeqW-1:0] watch_seq;
  always @(posedge clk) begin
    if (!started_reg) begin
      watch_seq <= watch_seq_in;
    end
  end

  wire dropping = ~ingress_rst_n | ~egress_rst_n | dut.egress_reset_seen_reg;

  // Allocation and records
  // The translator writes records in arrival order, one per allocation. A port in reset
  // allocates and writes nothing, and its unwritten records never come.
  wire           alloc_ok;
  wire [SeqW-1:0] alloc_seq;
  wire           alloc_fire = alloc_valid & alloc_ok;
  reg  [SeqW-1:0] arrived_reg;
  reg  [SeqW-1:0] written_reg;
  reg  [SeqW-1:0] late_left_reg;
  wire [SeqW-1:0] unwritten = arrived_reg - written_reg;
  wire           record_late = (late_left_reg != 0);
  wire [SeqW-1:0] rec_wr_seq = written_reg;

  always @* begin
    if (!ingress_rst_n) begin
      assume (!alloc_valid && !rec_wr_valid);
    end
    if (rec_wr_valid) begin
      assume (unwritten != 0);
    end
    assume (unwritten <= MaxUnwritten);
    if (alloc_valid && (unwritten == MaxUnwritten)) begin
      assume (rec_wr_valid);
    end
    assume (alloc_rows != 0);
    if (PROGRESS != 0) begin
      assume (ingress_rst_n && egress_rst_n);
    end
    // The order proof tells records apart by their offset, byte enables and four bits of
    // data, which keeps the bounded check fast enough
    if (WALK != 0) begin
      assume ((rec_wr_addr[`IPN_ADDR_W-1:4] == 0) && (rec_wr_length == 0) && (rec_wr_tc == 0) &&
              (rec_wr_attr == 0));
    end
  end

  // Skip markers only
  // The harness picks the cycle freely, as long as the queue then holds no write or ring.
  // This is the queue toward a one-way sender from the flip on.
  wire send_empty;
  reg  live_reg;
  wire live_start = live_in && !live_reg && rst_n;
  wire live = live_start || live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else if (live_start) begin
      live_reg <= 1'b1;
    end
  end

  always @* begin
    if (SKIP_ONLY != 0) begin
      if (live_start) begin
        assume (send_empty);
      end
      if (live && rec_wr_valid) begin
        assume (rec_wr_kind == `IPN_PREC_SKIP);
      end
    end
  end

  // No register records
  // From a free cycle at which none is pending, the translator writes no register record.
  // This is the queue from a one-way sender from the flip on.
  wire register_pending;

  always @* begin
    if (NO_REGISTER != 0) begin
      if (live_start) begin
        assume (!register_pending);
      end
      if (live && rec_wr_valid) begin
        assume (rec_wr_kind != `IPN_PREC_REGISTER);
      end
    end
  end

  // Egress: takes only a forwarded head, and a discard is a retirement
  wire head_valid;
  wire head_retire = (PROGRESS != 0) ? head_valid : head_retire_in & head_valid;
  wire head_discard = head_discard_in & head_retire;
  // The egress may call the forwarded head started at any time until it retires
  wire head_started = head_started_in & head_valid;

  // Ghost state
  reg  [SeqW-1:0] retire_expect_reg;
  reg  [Entries-1:0] sendable_reg;
  reg  [Entries-1:0] registers_reg;
  reg  [RecW-1:0] watch_rec_reg;
  reg  [`IPN_PREC_KIND_W-1:0] watch_kind_reg;
  reg  watch_written_reg;

  wire [SeqW-1:0] head_seq;
  wire [`IPN_ADDR_W-1:0] head_addr;
  wire [`IPN_LEN_W-1:0] head_length;
  wire [`IPN_BE_W-1:0] head_first_be;
  wire [`IPN_BE_W-1:0] head_last_be;
  wire [`IPN_TC_W-1:0] head_tc;
  wire [`IPN_ATTR_W-1:0] head_attr;
  wire discard_valid;
  wire [6:0] discard_count;
  wire doorbell_valid;
  wire register_valid;
  wire register_walk;
  wire records_clear;
  wire [OffsetW-1:0] register_offset;
  wire [63:0] register_data;
  wire [7:0] register_be;

  wire retire_fire = dut.retire_fire;
  wire [`IPN_PREC_KIND_W-1:0] head_kind = dut.head_kind_reg;
  wire [RecW-1:0] head_rec = {dut.head_rec_reg[RecW-1-:OffsetW], head_addr, head_length,
                              head_first_be, head_last_be, head_tc, head_attr};
  // The register write's fields in record order, and those of a record
  wire [OffsetW+64+8-1:0] register_fields = {register_offset, register_data, register_be};
  function automatic [OffsetW+64+8-1:0] fields_of(input [RecW-1:0] rec);
    fields_of = {rec[RecW-1-:OffsetW], rec[RecW-OffsetW-1-:64],
                 rec[`IPN_TC_W+`IPN_ATTR_W+:`IPN_BE_W],
                 rec[`IPN_BE_W+`IPN_TC_W+`IPN_ATTR_W+:`IPN_BE_W]};
  endfunction
  wire [RecW-1:0] rec_data = {rec_wr_offset, rec_wr_addr, rec_wr_length, rec_wr_first_be,
                              rec_wr_last_be, rec_wr_tc, rec_wr_attr};
  wire register_kind = (rec_wr_kind == `IPN_PREC_REGISTER);
  wire rec_stored = rec_wr_valid && !record_late && !dropping;
  wire [SeqW-1:0] arrived_next = arrived_reg + {{(SeqW - 1) {1'b0}}, alloc_fire};

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_reg       <= 0;
      written_reg       <= 0;
      late_left_reg     <= 0;
      retire_expect_reg <= 0;
      sendable_reg      <= 0;
      registers_reg     <= 0;
      watch_written_reg <= 1'b0;
    end else begin
      arrived_reg <= arrived_next;
      if (!ingress_rst_n) begin
        written_reg   <= arrived_reg;
        late_left_reg <= 0;
      end else begin
        written_reg <= written_reg + {{(SeqW - 1) {1'b0}}, rec_wr_valid};
        if (dropping) begin
          // Every allocated record not yet written now belongs to a flushed entry
          late_left_reg <= arrived_next - written_reg - {{(SeqW - 1) {1'b0}}, rec_wr_valid};
        end else begin
          late_left_reg <= late_left_reg - {{(SeqW - 1) {1'b0}}, rec_wr_valid & record_late};
        end
      end

      if (dropping) begin
        retire_expect_reg <= arrived_next;
        sendable_reg      <= 0;
        registers_reg     <= 0;
        watch_written_reg <= 1'b0;
      end else begin
        retire_expect_reg <= retire_expect_reg + {{(SeqW - 1) {1'b0}}, retire_fire};
        if (retire_fire) begin
          sendable_reg[head_seq[EntryW-1:0]] <= 1'b0;
          registers_reg[head_seq[EntryW-1:0]] <= 1'b0;
          if (head_seq == watch_seq) begin
            watch_written_reg <= 1'b0;
          end
        end
        if (rec_stored && (rec_wr_kind != `IPN_PREC_SKIP)) begin
          sendable_reg[rec_wr_seq[EntryW-1:0]] <= 1'b1;
        end
        if (rec_stored && register_kind) begin
          registers_reg[rec_wr_seq[EntryW-1:0]] <= 1'b1;
        end
        if (rec_stored && (rec_wr_seq == watch_seq)) begin
          watch_written_reg <= 1'b1;
          watch_rec_reg     <= rec_data;
          watch_kind_reg    <= rec_wr_kind;
        end
      end
    end
  end

  // Discards expected one cycle later: the writes and rings of a flush less a started head,
  // and every late write or ring. Register records count nowhere.
  integer bit_index;
  reg [EntryW:0] sendable_ones;
  reg [EntryW:0] register_ones;
  always @* begin
    sendable_ones = 0;
    register_ones = 0;
    for (bit_index = 0; bit_index < Entries; bit_index = bit_index + 1) begin
      sendable_ones = sendable_ones +
          {{EntryW{1'b0}}, sendable_reg[bit_index] && !registers_reg[bit_index]};
      register_ones = register_ones + {{EntryW{1'b0}}, registers_reg[bit_index]};
    end
  end

  reg [EntryW:0] discard_expect_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      discard_expect_reg <= 0;
    end else begin
      discard_expect_reg <= (dropping ? sendable_ones - {{EntryW{1'b0}}, head_started} : 0) +
          {{EntryW{1'b0}}, rec_wr_valid && (record_late || dropping) &&
           (rec_wr_kind != `IPN_PREC_SKIP) && !register_kind};
    end
  end

  // Register decisions of the cycle before, for the output register
  reg head_register_past;
  reg watch_head_past;
  reg late_write_past;
  reg register_valid_past;
  reg [OffsetW+64+8-1:0] late_fields_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      head_register_past  <= 1'b0;
      watch_head_past     <= 1'b0;
      late_write_past     <= 1'b0;
      register_valid_past <= 1'b0;
    end else begin
      head_register_past  <= retire_fire && (head_kind == `IPN_PREC_REGISTER);
      watch_head_past     <= retire_fire && (head_kind == `IPN_PREC_REGISTER) &&
          (head_seq == watch_seq);
      late_write_past     <= dut.late_write;
      register_valid_past <= register_valid;
    end
    late_fields_reg <= fields_of(rec_data);
  end

  // A cycle that drops, for the ring it would have rung in the next
  reg dropped_reg;
  always @(posedge clk) begin
    dropped_reg <= rst_n && dropping;
  end

  // Progress: cycles the oldest record has waited since it was written
  reg [3:0] head_wait_reg;
  wire oldest_written = (retire_expect_reg != arrived_reg) &&
      ((written_reg - retire_expect_reg) <= (arrived_reg - retire_expect_reg)) &&
      (written_reg != retire_expect_reg);
  always @(posedge clk) begin
    if (!rst_n || !oldest_written || retire_fire) begin
      head_wait_reg <= 0;
    end else if (head_wait_reg != 4'hF) begin
      head_wait_reg <= head_wait_reg + 4'd1;
    end
  end

  // Egress resets as the writes of the ingress port see them
  // A reset starts in the first cycle the egress port is in reset. A write waited at that
  // start when its start beat came then or before, so when its entry was allocated in that
  // cycle or the one after (the parser allocates a cycle after the start beat), or earlier.
  reg egress_down_reg;
  reg egress_start_past_reg;
  reg [Entries-1:0] waited_reg;
  wire egress_start = !egress_rst_n && !egress_down_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_down_reg       <= 1'b0;
      egress_start_past_reg <= 1'b0;
      waited_reg            <= 0;
    end else begin
      egress_down_reg       <= !egress_rst_n;
      egress_start_past_reg <= egress_start;
      if (egress_start) begin
        waited_reg <= {Entries{1'b1}};
      end else if (alloc_fire) begin
        waited_reg[arrived_reg[EntryW-1:0]] <= egress_start_past_reg;
      end
    end
  end

  // Order of register writes
  // The model keeps the register records not yet applied, in arrival order, each with its
  // arrival number and marked once an egress reset starts while it waits. A scratchpad write
  // so marked is discarded, because the data written ahead of it went toward the reset
  // port, and every other one is kept. Every write the queue decides must be the oldest
  // record left, and it leaves a cycle later with that record's fields. Once nothing is
  // pending, nothing is left. A reset of the ingress port discards every record, but a write
  // already decided in its first cycle still leaves.
  localparam integer ModelW = $clog2(MODEL_DEPTH);
  localparam integer ScratchFirstDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;
  localparam integer FieldsW = OffsetW + 64 + 8;

  reg [FieldsW-1:0] model_fields_reg [0:MODEL_DEPTH-1];
  reg [SeqW-1:0] model_seq_reg [0:MODEL_DEPTH-1];
  reg [MODEL_DEPTH-1:0] model_waited_reg;
  reg [ModelW:0] model_head_reg;
  reg [ModelW:0] model_tail_reg;
  reg model_inflight_reg;
  reg model_missing_reg;
  reg [FieldsW-1:0] model_inflight_fields_reg;

  // This cycle's view: a reset start marked, the arriving record added, marked scratchpad
  // writes at the front skipped
  wire model_push = rec_wr_valid && register_kind && ingress_rst_n;
  wire model_decide = dut.register_at_head || dut.late_write || dut.walk_write;
  wire [FieldsW-1:0] model_arriving = fields_of(rec_data);
  reg [MODEL_DEPTH-1:0] model_waited;
  reg [MODEL_DEPTH-1:0] model_scratch;
  reg [FieldsW-1:0] model_view [0:MODEL_DEPTH-1];
  reg [SeqW-1:0] model_seq_view [0:MODEL_DEPTH-1];
  reg [ModelW:0] model_tail;
  reg [ModelW:0] model_front;
  reg [ModelW:0] model_position;
  reg model_leading;
  integer model_index;

  always @* begin
    model_waited = model_waited_reg;
    if (egress_start) begin
      model_waited = {MODEL_DEPTH{1'b1}};
    end
    for (model_index = 0; model_index < MODEL_DEPTH; model_index = model_index + 1) begin
      model_view[model_index] = model_fields_reg[model_index];
      model_seq_view[model_index] = model_seq_reg[model_index];
    end
    if (model_push) begin
      model_waited[model_tail_reg[ModelW-1:0]] =
          egress_start || waited_reg[rec_wr_seq[EntryW-1:0]];
      model_view[model_tail_reg[ModelW-1:0]] = model_arriving;
      model_seq_view[model_tail_reg[ModelW-1:0]] = rec_wr_seq;
    end
    model_tail = model_tail_reg + {{ModelW{1'b0}}, model_push};
    for (model_index = 0; model_index < MODEL_DEPTH; model_index = model_index + 1) begin
      model_scratch[model_index] =
          (model_view[model_index][FieldsW-1-:OffsetW] >= ScratchFirstDw[OffsetW-1:0]) &&
          (model_view[model_index][FieldsW-1-:OffsetW] <
           ScratchFirstDw[OffsetW-1:0] + `IPN_SCRATCHPADS);
    end
    model_front = model_head_reg;
    model_leading = 1'b1;
    for (model_index = 0; model_index < MODEL_DEPTH; model_index = model_index + 1) begin
      model_position = model_head_reg + model_index[ModelW:0];
      model_leading = model_leading && (model_position != model_tail) &&
          model_waited[model_position[ModelW-1:0]] && model_scratch[model_position[ModelW-1:0]];
      model_front = model_front + {{ModelW{1'b0}}, model_leading};
    end
  end

  wire [ModelW:0] model_count = model_tail - model_front;

  // Records left that arrived before the head, any of them and those that did not wait at
  // a reset start
  reg [SeqW-1:0] model_distance;
  reg [ModelW:0] model_slot;
  reg model_before_head;
  reg model_fresh_before_head;
  integer list_index;

  always @* begin
    model_before_head = 1'b0;
    model_fresh_before_head = 1'b0;
    for (list_index = 0; list_index < MODEL_DEPTH; list_index = list_index + 1) begin
      model_slot = model_front + list_index[ModelW:0];
      model_distance = head_seq - model_seq_view[model_slot[ModelW-1:0]];
      if ((list_index < model_count) && (model_distance != 0) && !model_distance[SeqW-1]) begin
        model_before_head = 1'b1;
        if (!model_waited[model_slot[ModelW-1:0]]) begin
          model_fresh_before_head = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_head_reg     <= 0;
      model_tail_reg     <= 0;
      model_waited_reg   <= 0;
      model_inflight_reg <= 1'b0;
      model_missing_reg  <= 1'b0;
    end else begin
      if (model_push) begin
        model_fields_reg[model_tail_reg[ModelW-1:0]] <= model_arriving;
        model_seq_reg[model_tail_reg[ModelW-1:0]]    <= rec_wr_seq;
      end
      model_waited_reg   <= model_waited;
      model_inflight_reg <= model_decide && (model_count != 0);
      model_missing_reg  <= model_decide && (model_count == 0);
      model_inflight_fields_reg <= model_view[model_front[ModelW-1:0]];
      if (!ingress_rst_n) begin
        model_head_reg <= model_tail;
        model_tail_reg <= model_tail;
      end else begin
        model_head_reg <= model_front + {{ModelW{1'b0}}, model_decide && (model_count != 0)};
        model_tail_reg <= model_tail;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (WALK != 0)) begin
      a_walk_model_room : assert (model_count < MODEL_DEPTH);
      if (register_valid) begin
        a_walk_in_order : assert (!model_missing_reg);
        a_walk_fields : assert (!model_inflight_reg || (register_fields == model_inflight_fields_reg));
      end
      if (ingress_rst_n && !register_pending) begin
        a_walk_none_lost : assert (model_count == 0);
      end
      // A ring leaves after every register write of its port before it, and a forwarded
      // write is offered only once every register write before it that did not wait at a
      // reset start has been applied
      if (retire_fire && (head_kind == `IPN_PREC_DOORBELL)) begin
        a_walk_ring_order : assert (!model_before_head);
      end
      if (head_valid) begin
        a_walk_forward_order : assert (!model_fresh_before_head);
      end
    end
  end

  // Invariants that tie the queue to the ghost state, so that induction closes
  // The queue's retire count and entry count take a retirement a cycle late, the ghost's at
  // once, so both are compared with the retirement still on its way added back.
  localparam integer Prefetch = 4;
  wire [SeqW-1:0] queue_retire = dut.retire_count_reg + {{(SeqW - 1) {1'b0}}, dut.retire_late_reg};
  wire [EntryW:0] used = dut.entries_used_reg - {{EntryW{1'b0}}, dut.retire_late_reg};
  wire [SeqW-1:0] written_ahead = written_reg - retire_expect_reg;
  wire [SeqW-1:0] fetched = dut.fetch_seq_reg - queue_retire;
  wire [2:0] fifo_count = dut.fifo_count_reg;
  wire [1:0] fifo_rd = dut.fifo_rd_ptr_reg;
  wire [SeqW-1:0] watch_offset = watch_seq - retire_expect_reg;
  wire watch_live_written = (late_left_reg == 0) && ({1'b0, watch_offset} < {1'b0, written_ahead}) &&
      (watch_offset < {{(SeqW - EntryW - 1) {1'b0}}, used});

  integer k;
  reg [SeqW-1:0] seq;
  reg [1:0] slot;
  reg entries_ok;
  reg fifo_ok;

  always @* begin
    entries_ok = 1'b1;
    for (k = 0; k < Entries; k = k + 1) begin
      seq = retire_expect_reg + k[SeqW-1:0];
      if (k < used) begin
        if (dut.entry_written_reg[seq[EntryW-1:0]] !=
            ((late_left_reg == 0) && (k[SeqW-1:0] < written_ahead))) begin
          entries_ok = 1'b0;
        end
        if (sendable_reg[seq[EntryW-1:0]] != (dut.entry_written_reg[seq[EntryW-1:0]] &&
            (dut.entry_kind_reg[seq[EntryW-1:0]] != `IPN_PREC_SKIP))) begin
          entries_ok = 1'b0;
        end
        if (registers_reg[seq[EntryW-1:0]] != (dut.entry_written_reg[seq[EntryW-1:0]] &&
            (dut.entry_kind_reg[seq[EntryW-1:0]] == `IPN_PREC_REGISTER))) begin
          entries_ok = 1'b0;
        end
      end else if (sendable_reg[seq[EntryW-1:0]] || registers_reg[seq[EntryW-1:0]]) begin
        entries_ok = 1'b0;
      end
    end

    fifo_ok = 1'b1;
    for (k = 0; k < Prefetch; k = k + 1) begin
      slot = fifo_rd + k[1:0];
      seq = retire_expect_reg + k[SeqW-1:0];
      if (k < fifo_count) begin
        if ((dut.fifo_seq_reg[slot] != seq) ||
            (dut.fifo_kind_reg[slot] != dut.entry_kind_reg[seq[EntryW-1:0]])) begin
          fifo_ok = 1'b0;
        end
        if ((seq == watch_seq) && (dut.fifo_rec_reg[slot] != watch_rec_reg)) begin
          fifo_ok = 1'b0;
        end
      end
    end
  end

  wire counts_ok = (dut.arrival_count_reg == arrived_reg) && (queue_retire == retire_expect_reg) &&
      (used == arrived_reg - retire_expect_reg) && (used <= Entries);
  wire written_ok = (late_left_reg != 0) ?
      ((written_reg + late_left_reg == retire_expect_reg) && (late_left_reg <= MaxUnwritten)) :
      (written_ahead <= {{(SeqW - EntryW - 1) {1'b0}}, used});
  wire fetch_ok = (fetched == {5'd0, fifo_count} + {7'd0, dut.fetch_pending_reg}) &&
      (late_left_reg != 0 ? fetched == 0 : fetched <= written_ahead) &&
      (!dut.fetch_pending_reg || (dut.pending_seq_reg == dut.fetch_seq_reg - 8'd1)) &&
      (!dut.fetch_pending_reg || (dut.pending_seq_reg != watch_seq) ||
       (dut.fetch_rec == watch_rec_reg)) &&
      (!dut.fetch_bypass_reg || dut.fetch_pending_reg) &&
      (fifo_count <= 3'd3) && (dut.fifo_wr_ptr_reg == fifo_rd + fifo_count[1:0]);
  wire watch_ok = (watch_written_reg == watch_live_written) &&
      (!watch_written_reg ||
       ((dut.entry_kind_reg[watch_seq[EntryW-1:0]] == watch_kind_reg) &&
        (dut.u_header_ram.g_flops.storage[watch_seq[EntryW-1:0]] == watch_rec_reg)));
  wire head_ok = (fifo_count == 0) ||
      ((dut.head_seq_reg == dut.fifo_seq_reg[fifo_rd]) &&
       (dut.head_kind_reg == dut.fifo_kind_reg[fifo_rd]) &&
       (dut.head_rec_reg == dut.fifo_rec_reg[fifo_rd]));
  // While the walk holds the header RAM, and in the cycle its read data comes back, the
  // prefetch has taken a record only from the write port
  wire walk_ok = (!(dut.walk_active_reg || dut.walk_fetch_reg) || !dut.fetch_pending_reg ||
                  dut.fetch_bypass_reg) &&
      (dut.walk_active_reg == (dut.walk_seq_reg != dut.walk_end_reg)) &&
      // Without a reset no record is ever late and no walk runs
      ((PROGRESS == 0) || (!dut.walk_busy && (late_left_reg == 0)));
  wire sendable_ok = (dut.sendable_count_reg -
                      {{EntryW{1'b0}}, dut.sendable_retired_reg} == sendable_ones) &&
      (dut.register_count_reg - {{EntryW{1'b0}}, dut.register_retired_reg} == register_ones) &&
      (!dut.register_retired_reg || (dut.register_count_reg != 0));

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (counts_ok);
        assert (written_ok);
        assert (fetch_ok);
        assert (watch_ok);
        assert (head_ok);
        assert (sendable_ok);
        assert (entries_ok);
        assert (fifo_ok);
        assert (walk_ok);
      end

      // The walk's check asserts only its own properties, because the other modes prove
      // these without a bound
      if (WALK == 0) begin
        // Order: records leave one by one in arrival order, each once, and only once written
        if (retire_fire) begin
          a_order_next : assert (head_seq == retire_expect_reg);
          a_order_allocated : assert (retire_expect_reg != arrived_reg);
          a_order_written : assert (written_reg != retire_expect_reg);
        end

        // Integrity: the record followed leaves with the kind and fields written for it
        if (retire_fire && (head_seq == watch_seq)) begin
          a_intact_written : assert (watch_written_reg);
          a_intact_kind : assert (head_kind == watch_kind_reg);
          a_intact_record : assert (head_kind != `IPN_PREC_FORWARD || head_rec == watch_rec_reg);
        end
        if (head_valid && (head_seq == watch_seq)) begin
          a_intact_head : assert (head_rec == watch_rec_reg);
        end

        // Flush: every written write or ring is sent or counted as discarded, once
        a_flush_discard_valid : assert (discard_valid == (discard_expect_reg != 0));
        a_flush_discard_count :
        assert (!discard_valid || (discard_count == {{(6 - EntryW) {1'b0}}, discard_expect_reg}));
        a_flush_send_empty : assert (send_empty == ((sendable_reg == 0) && !dut.walk_busy));

        // Reset: nothing at the head takes effect in a cycle that drops, the first one
        // included. A register write then comes only from a record on its way in.
        if (dropping) begin
          a_drop_no_retire : assert (!retire_fire);
          a_drop_no_head_register : assert (!dut.register_at_head);
        end
        if (dropped_reg) begin
          a_drop_no_ring : assert (!doorbell_valid);
        end

        // Skip markers only: no head, no ring and no register write reach the egress
        if ((SKIP_ONLY != 0) && live) begin
          a_skip_send_empty : assert (send_empty);
          a_skip_no_head : assert (!head_valid);
        end
        // The doorbell report and the register write are registered, so a ring or a write
        // that retired in the cycle before can still show in the first one
        if ((SKIP_ONLY != 0) && live_reg) begin
          a_skip_no_doorbell : assert (!doorbell_valid);
          a_skip_no_register : assert (!register_valid);
        end

        // Register records: a write leaves through the output register a cycle after its
        // record retires at the head, with the fields it was written with, and so does one
        // whose record comes in for an entry that an egress reset flushed while no walk runs.
        // The walk, the head and such a record never decide a write in the same cycle. The
        // pending flag is up while a register record is queued or on its way in, and until the
        // cycle after a write has left.
        if (head_register_past) begin
          a_register_at_head : assert (register_valid);
          if (watch_head_past) begin
            a_register_fields : assert (register_fields == fields_of(watch_rec_reg));
          end
        end
        if (late_write_past) begin
          a_register_fields_at_once :
          assert (register_valid && (register_fields == late_fields_reg));
        end
        a_register_one_source :
        assert ($countones({dut.register_at_head, dut.late_write, dut.walk_write}) <= 1);
        if ((registers_reg != 0) || (rec_wr_valid && register_kind) || register_valid ||
            register_valid_past) begin
          a_register_pending : assert (register_pending);
        end
        if ((NO_REGISTER != 0) && live) begin
          a_no_register_pending : assert (!register_pending);
          a_no_register_walk : assert (!register_walk);
          a_no_register_write : assert (!register_valid);
        end

        // Nothing of the port is ahead of a record decided under records_clear
        if (records_clear) begin
          a_records_clear :
          assert ((sendable_reg == 0) && !register_pending &&
                  !(rec_wr_valid && (rec_wr_kind != `IPN_PREC_SKIP)));
        end

        // While the walk runs, no register write or ring leaves the head, and while it holds
        // a register write that did not wait at the reset's start, no forwarded write is
        // offered or retires either
        if (retire_fire &&
            ((head_kind == `IPN_PREC_REGISTER) || (head_kind == `IPN_PREC_DOORBELL))) begin
          a_walk_holds_head : assert (!dut.walk_busy);
        end
        if (dut.walk_busy && dut.walk_fresh_reg) begin
          a_walk_holds_forward :
          assert (!head_valid && !(retire_fire && (head_kind == `IPN_PREC_FORWARD)));
        end
      end

      // Progress
      if (PROGRESS != 0) begin
        a_head_progress : assert (head_wait_reg <= HEAD_BOUND);
      end
    end
  end

  ipn_posted_queue dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingress_rst_n       (ingress_rst_n),
      .egress_rst_n        (egress_rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_rows          (alloc_rows),
      .alloc_data_credits  (alloc_data_credits),
      .alloc_ok            (alloc_ok),
      .alloc_seq           (alloc_seq),
      .alloc_row           (),
      .arrival_count       (),
      .pay_wr_valid        (1'b0),
      .pay_wr_row          ({`IPN_PQ_ROW_W{1'b0}}),
      .pay_wr_data         ({`IPN_DATA_W{1'b0}}),
      .rec_wr_valid        (rec_wr_valid),
      .rec_wr_seq          (rec_wr_seq),
      .rec_wr_kind         (rec_wr_kind),
      .rec_wr_addr         (rec_wr_addr),
      .rec_wr_length       (rec_wr_length),
      .rec_wr_first_be     (rec_wr_first_be),
      .rec_wr_last_be      (rec_wr_last_be),
      .rec_wr_tc           (rec_wr_tc),
      .rec_wr_attr         (rec_wr_attr),
      .rec_wr_offset       (rec_wr_offset),
      .head_valid          (head_valid),
      .head_seq            (head_seq),
      .head_addr           (head_addr),
      .head_length         (head_length),
      .head_first_be       (head_first_be),
      .head_last_be        (head_last_be),
      .head_tc             (head_tc),
      .head_attr           (head_attr),
      .head_row            (),
      .head_retire         (head_retire),
      .head_discard        (head_discard),
      .head_started        (head_started),
      .flush               (),
      .pay_rd_en           (1'b0),
      .pay_rd_row          ({`IPN_PQ_ROW_W{1'b0}}),
      .pay_rd_data         (),
      .retire_count        (),
      .release_valid       (),
      .release_retired     (),
      .retired_ph          (),
      .retired_pd          (),
      .quiet_ph            (),
      .quiet_pd            (),
      .discard_valid       (discard_valid),
      .discard_count       (discard_count),
      .discard_cause_egress(),
      .doorbell_valid      (doorbell_valid),
      .doorbell_bits       (),
      .register_valid      (register_valid),
      .register_offset     (register_offset),
      .register_data       (register_data),
      .register_be         (register_be),
      .register_pending    (register_pending),
      .register_walk       (register_walk),
      .records_clear       (records_clear),
      .send_empty          (send_empty)
  );

endmodule
