// Assertions of the posted queue and of its two RAM wrappers

`include "ipn_defs.vh"

module ipn_posted_queue_checker (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              dropping,
    input wire [            `IPN_SEQ_W-1:0] arrival_count,
    input wire [            `IPN_SEQ_W-1:0] retire_count,
    input wire [        `IPN_PQ_ENTRY_W:0] entries_used,
    input wire [          `IPN_PQ_ROW_W:0] rows_free,
    input wire                              alloc_valid,
    input wire                              alloc_ok,
    input wire [       `IPN_MAX_ROWS_W-1:0] alloc_rows,
    input wire                              rec_wr_valid,
    input wire                              rec_fire,
    input wire [            `IPN_SEQ_W-1:0] rec_wr_seq,
    input wire [      `IPN_PREC_KIND_W-1:0] rec_wr_kind,
    input wire [     `IPN_PQ_ENTRIES-1:0] entry_written,
    input wire                              fetch_fire,
    input wire [      `IPN_PQ_ENTRY_W-1:0] fetch_entry,
    input wire [                       2:0] fifo_count,
    input wire                              fetch_pending,
    input wire                              pay_wr_valid,
    input wire [         `IPN_PQ_ROW_W-1:0] pay_wr_row,
    input wire                              pay_rd_en,
    input wire [         `IPN_PQ_ROW_W-1:0] pay_rd_row,
    input wire                              head_valid,
    input wire                              head_present,
    input wire [            `IPN_SEQ_W-1:0] head_seq,
    input wire [      `IPN_PREC_KIND_W-1:0] head_kind,
    input wire                              retire_fire,
    input wire                              head_retire,
    input wire                              head_discard,
    input wire                              head_started,
    input wire                              release_valid,
    input wire [        `IPN_REL_HDR_W-1:0] release_ph,
    input wire [       `IPN_REL_DATA_W-1:0] release_pd,
    input wire [  `IPN_TLP_DATA_CRED_W-1:0] head_credits,
    input wire                              flush,
    input wire                              alloc_sender,
    input wire [  `IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits,
    input wire [       `IPN_HDR_CRED_W-1:0] overflow_headers_held,
    input wire [      `IPN_DATA_CRED_W-1:0] overflow_data_held,
    input wire                              front_valid,
    input wire [        `IPN_PQ_ENTRY_W:0] front_ahead,
    input wire                              back_valid,
    input wire [        `IPN_PQ_ENTRY_W:0] back_ahead,
    input wire                              discard_valid,
    input wire [                       6:0] discard_count,
    input wire                              head_matches,
    input wire                              send_empty,
    input wire                              doorbell_valid,
    input wire                              alloc_fire,
    input wire [`IPN_BAR0_OFFSET_W-2+`IPN_ADDR_W+`IPN_LEN_W+2*`IPN_BE_W+`IPN_TC_W+`IPN_ATTR_W-1:0] rec_data,
    input wire [`IPN_BAR0_OFFSET_W-2+`IPN_ADDR_W+`IPN_LEN_W+2*`IPN_BE_W+`IPN_TC_W+`IPN_ATTR_W-1:0] head_rec,
    input wire                              register_valid,
    input wire [    `IPN_BAR0_OFFSET_W-3:0] register_offset,
    input wire [                      63:0] register_data,
    input wire [                       7:0] register_be,
    input wire                              register_pending,
    input wire                              register_walk,
    input wire                              records_clear,
    input wire                              ingress_rst_n,
    input wire                              rec_store,
    input wire                              walk_join,
    input wire                              header_rd_en,
    input wire [      `IPN_PQ_ENTRY_W-1:0] header_rd_addr,
    input wire                              walk_active,
    input wire [            `IPN_SEQ_W-1:0] walk_seq,
    input wire [            `IPN_SEQ_W-1:0] walk_end,
    input wire                              walk_fetch,
    input wire                              walk_loaded,
    input wire                              walk_busy,
    input wire                              walk_read,
    input wire [      `IPN_PQ_ENTRY_W-1:0] walk_entry,
    input wire                              register_at_head,
    input wire                              late_write,
    input wire                              walk_write,
    input wire                              egress_rst_n,
    input wire [     `IPN_PQ_ENTRIES-1:0] entry_fresh,
    input wire                              fetch_bypass,
    input wire [            `IPN_SEQ_W-1:0] fetch_seq,
    input wire [            `IPN_SEQ_W-1:0] pending_seq,
    input wire [`IPN_BAR0_OFFSET_W-2+`IPN_ADDR_W+`IPN_LEN_W+2*`IPN_BE_W+`IPN_TC_W+`IPN_ATTR_W-1:0] fetch_rec
);

  // rst_n in the cycle before. A property that compares cycles starts only once it is high,
  // because a reset of one cycle changes the state the property looks back on.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // First cycle of a reset of the egress port, and the cycle after it, in which the parser
  // allocates for a start beat of that first cycle
  logic egress_low_past;
  logic egress_start_past;
  wire  egress_start = !egress_rst_n && !egress_low_past;

  always_ff @(posedge clk) begin
    egress_low_past   <= rst_n && !egress_rst_n;
    egress_start_past <= rst_n && egress_start;
  end

  localparam int OffsetW = `IPN_BAR0_OFFSET_W - 2;
  localparam int RecordW = OffsetW + `IPN_ADDR_W + `IPN_LEN_W + 2 * `IPN_BE_W + `IPN_TC_W +
      `IPN_ATTR_W;
  // Record fields, from the low end: attributes, TC, last and first BE, length, address
  localparam int RecLastBeLsb = `IPN_ATTR_W + `IPN_TC_W;
  localparam int RecFirstBeLsb = RecLastBeLsb + `IPN_BE_W;
  localparam int RecAddrLsb = RecFirstBeLsb + `IPN_BE_W + `IPN_LEN_W;
  localparam int RecOffsetLsb = RecAddrLsb + `IPN_ADDR_W;
  // Cycles the oldest written record may wait at an egress that is always ready. The unit
  // proof gives the same bound.
  localparam int HeadBound = 2;
  localparam int ScratchFirstDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;

  // Occupancy bounds and consistency
  a_entries_bound :
  assert property (@(posedge clk) disable iff (!rst_n) entries_used <= `IPN_PQ_ENTRIES);
  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_free <= `IPN_PQ_ROWS);
  a_entries_match_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      entries_used == {1'b0, arrival_count - retire_count});
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ok |-> (entries_used < `IPN_PQ_ENTRIES) && (rows_free >= alloc_rows));
  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (release_ph != 0) || (release_pd != 0));
  a_lump_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && $past(dropping) |-> release_ph <= `IPN_PQ_ENTRIES + 1);

  // Every record is written once into a live, unwritten entry
  a_record_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_fire |-> !entry_written[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]]);

  // The RAM wrappers never see a read and a write of one address in a cycle
  a_header_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rec_store && header_rd_en && (rec_wr_seq[`IPN_PQ_ENTRY_W-1:0] == header_rd_addr)));
  a_payload_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pay_wr_valid && pay_rd_en && (pay_wr_row == pay_rd_row)));

  // Prefetch FIFO
  a_prefetch_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, fifo_count} + {3'd0, fetch_pending}) <= 4);

  // The head registers hold the FIFO entry at the read pointer
  a_head_register :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count != 0 |-> head_matches);

  // Egress handshake
  a_retire_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n || dropping) head_retire |-> head_valid);
  a_discard_with_retire :
  assert property (@(posedge clk) disable iff (!rst_n) head_discard |-> head_retire);

  // Drop empties the queue in the next cycle
  a_drop_empties :
  assert property (@(posedge clk) disable iff (!rst_n) dropping |=> (entries_used == 0));

  // Records other than skip markers, kept as one bit per entry, and among them the writes
  // and rings that a reset counts and the register writes
  reg [`IPN_PQ_ENTRIES-1:0] sendable_ref;
  reg [`IPN_PQ_ENTRIES-1:0] discardable_ref;
  reg [`IPN_PQ_ENTRIES-1:0] register_ref;

  function automatic logic counted_kind(input logic [`IPN_PREC_KIND_W-1:0] kind);
    return (kind == `IPN_PREC_FORWARD) || (kind == `IPN_PREC_DOORBELL);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || dropping) begin
      sendable_ref <= {`IPN_PQ_ENTRIES{1'b0}};
      discardable_ref <= {`IPN_PQ_ENTRIES{1'b0}};
      register_ref <= {`IPN_PQ_ENTRIES{1'b0}};
    end else begin
      if (retire_fire) begin
        sendable_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]] <= 1'b0;
        discardable_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]] <= 1'b0;
        register_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]] <= 1'b0;
      end
      if (rec_fire && (rec_wr_kind != `IPN_PREC_SKIP)) begin
        sendable_ref[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]] <= 1'b1;
      end
      if (rec_fire && counted_kind(rec_wr_kind)) begin
        discardable_ref[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]] <= 1'b1;
      end
      if (rec_fire && (rec_wr_kind == `IPN_PREC_REGISTER)) begin
        register_ref[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]] <= 1'b1;
      end
    end
  end

  // Entries whose start beat came after the first cycle of the last egress reset. A flushed
  // scratchpad write of such an entry had nothing of its port ahead of it toward that port,
  // so it is kept, unless a further egress reset starts before it takes effect.
  reg [`IPN_PQ_ENTRIES-1:0] fresh_ref;
  wire record_fresh = fresh_ref[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]] && !egress_start;

  always @(posedge clk) begin
    if (!rst_n || egress_start) begin
      fresh_ref <= {`IPN_PQ_ENTRIES{1'b0}};
    end else if (alloc_fire) begin
      fresh_ref[arrival_count[`IPN_PQ_ENTRY_W-1:0]] <= !egress_start_past;
    end
  end

  a_fresh_flags :
  assert property (@(posedge clk) disable iff (!rst_n) entry_fresh == fresh_ref);

  a_send_empty_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_empty == ((sendable_ref == 0) && !walk_busy));
  a_send_empty_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_present && (head_kind != `IPN_PREC_SKIP) |-> !send_empty);
  // After a drop only the walk keeps the queue from being empty
  a_send_empty_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) dropping |=> send_empty == !walk_busy);
  a_send_empty_skip_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_empty && !(rec_fire && (rec_wr_kind != `IPN_PREC_SKIP)) |=> send_empty);

  // A queue that holds only skip markers offers no head and rings no doorbell. With the
  // property above, this keeps the queue toward a one-way sender quiet.
  a_empty_no_head :
  assert property (@(posedge clk) disable iff (!rst_n) send_empty |-> !head_valid);
  a_empty_no_doorbell :
  assert property (@(posedge clk) disable iff (!rst_n) send_empty |=> !doorbell_valid);
  a_empty_no_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_empty |-> !(retire_fire && (head_kind == `IPN_PREC_REGISTER)));

  // A queued register write, or one on its way in, keeps the pending flag up, and so does
  // a write in the output register until the cycle after it
  a_register_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (register_ref != 0) || (rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER)) |->
      register_pending);
  a_register_pending_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      register_valid |-> register_pending && register_walk ##1 register_pending && register_walk);

  // Entries flushed before their record was written, kept by arrival number. A new
  // allocation of an arrival number clears what an earlier flush left of it.
  localparam integer Seqs = 1 << `IPN_SEQ_W;

  reg  [      Seqs-1:0] flushed_ref;
  reg  [      Seqs-1:0] flush_unwritten;
  reg  [`IPN_SEQ_W-1:0] flush_seq;
  wire [      Seqs-1:0] alloc_bit;
  wire [      Seqs-1:0] record_bit;
  wire                  record_flushed;

  assign alloc_bit = alloc_fire ? ({{(Seqs - 1) {1'b0}}, 1'b1} << arrival_count) : 0;
  assign record_bit = rec_wr_valid ? ({{(Seqs - 1) {1'b0}}, 1'b1} << rec_wr_seq) : 0;
  assign record_flushed = rec_wr_valid && (dropping || flushed_ref[rec_wr_seq]);

  always @* begin
    flush_unwritten = alloc_bit;
    for (int offset = 0; offset < `IPN_PQ_ENTRIES; offset++) begin
      flush_seq = retire_count + offset[`IPN_SEQ_W-1:0];
      if ((offset < entries_used) && !entry_written[flush_seq[`IPN_PQ_ENTRY_W-1:0]]) begin
        flush_unwritten[flush_seq] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flushed_ref <= 0;
    end else if (dropping) begin
      flushed_ref <= (flushed_ref | flush_unwritten) & ~record_bit;
    end else begin
      flushed_ref <= flushed_ref & ~record_bit & ~alloc_bit;
    end
  end

  // A record comes before its entry is allocated again, so a record of a flushed entry that
  // the walk stores never lands on a later arrival. The unit proofs take this as a premise.
  wire [`IPN_SEQ_W-1:0] record_age = arrival_count - rec_wr_seq;

  a_record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr_valid |-> record_age < `IPN_PQ_ENTRIES);

  // Every record either fills a live entry or belongs to a flushed one
  a_record_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr_valid && !dropping |-> rec_fire != flushed_ref[rec_wr_seq]);

  // Register writes leave through the output register: from a record that retires at the
  // head, from the walk after an egress reset, or from a record that comes in for a flushed
  // entry while no walk runs. The three never meet, because the output register would keep
  // only one of them.
  wire register_arrives = rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER);
  wire register_head = retire_fire && (head_kind == `IPN_PREC_REGISTER);

  a_register_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) register_head |=> register_valid);
  a_register_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({register_at_head, late_write, walk_write}));

  // Nothing at the head takes effect while the queue drops, the first cycle of a reset
  // included. A register write decided then comes only from a record on its way in or from
  // the walk.
  a_drop_no_retire :
  assert property (@(posedge clk) disable iff (!rst_n) dropping |-> !retire_fire);
  a_drop_no_head_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropping && (register_at_head || late_write || walk_write) |->
      (register_arrives && !flush) || walk_loaded);
  a_drop_no_ring :
  assert property (@(posedge clk) disable iff (!rst_n) dropping |=> !doorbell_valid);

  // A write the egress has started is the written forward record at the head
  a_started_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_started |-> head_valid && sendable_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]]);

  // Discards count the written writes and rings of a flush, less a head write that has
  // started, and each write or ring whose record arrives for a flushed entry, never a skip or
  // register record
  reg [`IPN_PQ_ENTRY_W:0] discard_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_expected <= 0;
    end else begin
      discard_expected <= (dropping ? $countones(discardable_ref) - head_started : 0) +
          (record_flushed && counted_kind(rec_wr_kind));
    end
  end

  a_discard_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (discard_valid == (discard_expected != 0)) &&
      (!discard_valid || (discard_count == discard_expected)));

  // Order: records leave one at a time in arrival order, and a flush drops every record
  // allocated up to and in its cycle
  logic [`IPN_SEQ_W-1:0] retire_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) retire_expect <= '0;
    else if (dropping) retire_expect <= arrival_count + alloc_fire;
    else if (retire_fire) retire_expect <= retire_expect + 1'b1;
  end

  a_retire_in_order:
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fire |-> (head_seq == retire_expect) && entry_written[head_seq[`IPN_PQ_ENTRY_W-1:0]]);

  // Integrity: a record leaves with the kind and fields it was written with
  logic [RecordW-1:0] record_ref[`IPN_PQ_ENTRIES];
  logic [`IPN_PREC_KIND_W-1:0] kind_ref[`IPN_PQ_ENTRIES];

  always_ff @(posedge clk) begin
    if (rec_fire || walk_join) begin
      record_ref[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]] <= rec_data;
      kind_ref[rec_wr_seq[`IPN_PQ_ENTRY_W-1:0]]   <= rec_wr_kind;
    end
  end

  a_record_intact:
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fire |-> (head_kind == kind_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]]) &&
      ((head_kind == `IPN_PREC_SKIP) || (head_kind == `IPN_PREC_DOORBELL) ||
       (head_rec == record_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]])));

  // Prefetch in arrival order from the last drop. While the walk holds the header RAM, the
  // record written for the next entry is taken from the write port in its own cycle when the
  // FIFO has room, and no other record is.
  logic [`IPN_SEQ_W-1:0] fetch_next;
  wire fetch_room = ({1'b0, fifo_count} + {3'd0, fetch_pending}) < 3;
  wire next_record = rec_fire && (rec_wr_seq == fetch_next);

  always_ff @(posedge clk) begin
    if (!rst_n) fetch_next <= '0;
    else if (dropping) fetch_next <= arrival_count + alloc_fire;
    else if (fetch_fire || fetch_bypass) fetch_next <= fetch_next + 1'b1;
  end

  a_fetch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_fire || fetch_bypass) |-> (fetch_seq == fetch_next) && !(fetch_fire && fetch_bypass));
  a_bypass_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_bypass |-> walk_active && next_record && fetch_room);
  a_bypass_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active && next_record && fetch_room |-> fetch_bypass);
  a_prefetch_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_pending |-> fetch_rec == record_ref[pending_seq[`IPN_PQ_ENTRY_W-1:0]]);

  // A register write carries the fields its record was written with, a cycle after the
  // record retires or comes in
  localparam int FieldsW = OffsetW + 64 + 8;

  function automatic logic [FieldsW-1:0] fields_of(input logic [RecordW-1:0] rec);
    return {rec[RecOffsetLsb+:OffsetW], rec[RecAddrLsb+:`IPN_ADDR_W],
            rec[RecLastBeLsb+:`IPN_BE_W], rec[RecFirstBeLsb+:`IPN_BE_W]};
  endfunction

  function automatic logic scratch_offset(input logic [OffsetW-1:0] offset);
    return (offset >= ScratchFirstDw) && (offset < ScratchFirstDw + `IPN_SCRATCHPADS);
  endfunction

  wire [FieldsW-1:0] register_fields = {register_offset, register_data, register_be};
  logic [FieldsW-1:0] head_fields_past;
  logic [FieldsW-1:0] arriving_fields_past;

  always_ff @(posedge clk) begin
    head_fields_past     <= fields_of(record_ref[head_seq[`IPN_PQ_ENTRY_W-1:0]]);
    arriving_fields_past <= fields_of(rec_data);
  end

  a_register_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      register_head |=> register_fields == head_fields_past);
  a_register_fields_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_write |=> register_fields == arriving_fields_past);

  // The counts take a retirement a cycle late
  logic retire_counted;
  wire [`IPN_SEQ_W-1:0] retire_exact = retire_count + retire_counted;
  wire [`IPN_PQ_ENTRY_W:0] entries_exact = entries_used - retire_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) retire_counted <= 1'b0;
    else retire_counted <= retire_fire;
  end

  a_late_retire_counted :
  assert property (@(posedge clk) disable iff (!rst_n) retire_counted |-> entries_used != 0);

  // A register record with a fresh entry joined the walk that still runs
  logic walk_fresh_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !ingress_rst_n) walk_fresh_seen <= 1'b0;
    else walk_fresh_seen <= (walk_fresh_seen && walk_busy) ||
        (walk_join && (rec_wr_kind == `IPN_PREC_REGISTER) && record_fresh);
  end

  // Progress: the oldest record, once written, leaves within the bound while the egress
  // takes every forwarded head. The wait counts from the end of the walk for a record the
  // prefetch has not taken while the walk runs, and from the end of its hold for a head the
  // walk holds.
  wire oldest_written = (entries_exact != 0) &&
      entry_written[retire_exact[`IPN_PQ_ENTRY_W-1:0]];
  wire head_walk_held = walk_busy && head_present && (walk_fresh_seen ||
      (head_kind == `IPN_PREC_REGISTER) || (head_kind == `IPN_PREC_DOORBELL));
  logic [3:0] head_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || dropping || (walk_active && (fetch_seq == retire_exact)) || head_walk_held ||
        !oldest_written || retire_fire || (head_valid && !head_retire))
      head_wait <= '0;
    else if (head_wait != '1) head_wait <= head_wait + 4'd1;
  end

  a_head_progress:
  assert property (@(posedge clk) disable iff (!rst_n) head_wait <= HeadBound);

  // Walk after an egress reset
  // The register records queued at a reset of the egress port alone, and those that come in
  // for its flushed entries, are read once more in arrival order, and the writes among them
  // that are not scratchpad writes are applied. The model keeps every register record not
  // yet applied, in arrival order, marked once a flush has taken its entry and while its
  // entry is fresh. A flushed scratchpad write is discarded unless it is fresh. Each write
  // that the queue decides must be the oldest record left, with its fields, and once nothing
  // is pending none is left.
  typedef struct packed {
    logic [FieldsW-1:0] fields;
    logic               flushed;
    logic               fresh;
  } register_rec_t;

  wire egress_flush = dropping && ingress_rst_n;
  wire register_decide = register_at_head || late_write || walk_write;

  register_rec_t       expected[$];
  int                  expected_count;
  logic                inflight_valid;
  logic [FieldsW-1:0]  inflight_fields;
  int                  walk_left;
  logic [`IPN_SEQ_W-1:0] walk_next;
  logic                walk_underflow;
  logic                register_missing;
  int                  fresh_waiting;

  // Register records the walk knows of in this cycle, before it reads one
  wire walk_read_register = walk_read && (kind_ref[walk_entry] == `IPN_PREC_REGISTER);
  int walk_known;

  always_comb begin
    walk_known = walk_left + (egress_flush ? $countones(register_ref) : 0) +
        int'(walk_join && (rec_wr_kind == `IPN_PREC_REGISTER));
  end

  always_ff @(posedge clk) begin
    int waiting;
    if (!rst_n) begin
      expected.delete();
      inflight_valid   <= 1'b0;
      register_missing <= 1'b0;
      walk_left        <= 0;
      walk_underflow   <= 1'b0;
    end else begin
      // A flush of the egress port marks what is queued, and a record that comes in for a
      // flushed entry is marked as it comes
      if (egress_flush) begin
        foreach (expected[index]) expected[index].flushed = 1'b1;
      end
      if (egress_start) begin
        foreach (expected[index]) expected[index].fresh = 1'b0;
      end
      if (register_arrives && ingress_rst_n) begin
        expected.push_back('{fields: fields_of(rec_data), flushed: record_flushed,
                             fresh: record_fresh});
      end
      while (expected.size() != 0 && expected[0].flushed && !expected[0].fresh &&
             scratch_offset(expected[0].fields[FieldsW-1-:OffsetW])) begin
        void'(expected.pop_front());
      end

      // A write decided in the first cycle of the ingress port's reset still leaves, so it
      // is taken before the reset clears the model
      register_missing <= register_decide && (expected.size() == 0);
      inflight_valid   <= register_decide && (expected.size() != 0);
      if (register_decide && (expected.size() != 0)) begin
        inflight_fields  <= expected[0].fields;
        void'(expected.pop_front());
      end
      if (!ingress_rst_n) begin
        expected.delete();
      end

      // Register records the walk has still to read
      if (!ingress_rst_n) begin
        walk_left <= 0;
      end else begin
        walk_left <= walk_known - int'(walk_read_register);
      end
      walk_underflow <= walk_read_register && (walk_known == 0);
    end
    expected_count <= (!rst_n || !ingress_rst_n) ? 0 : expected.size();
    waiting = 0;
    foreach (expected[index]) waiting += int'(expected[index].flushed && expected[index].fresh);
    fresh_waiting <= (!rst_n || !ingress_rst_n) ? 0 : waiting;
  end

  // The next entry the walk must read: the oldest that had not retired when the walk began
  always_ff @(posedge clk) begin
    if (egress_flush && !walk_active && (register_ref != 0)) begin
      walk_next <= retire_expect;
    end else if (walk_read) begin
      walk_next <= walk_next + 1'b1;
    end
  end

  a_register_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) register_valid |-> !register_missing);
  a_register_fields_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      register_valid && inflight_valid |-> register_fields == inflight_fields);
  a_register_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !ingress_rst_n)
      !register_pending |-> expected_count == 0);

  // The walk holds the prefetch, reads the flushed entries in sequence from the oldest, and
  // runs until it has read every register record of the flushed entries
  a_walk_no_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) walk_active |-> !fetch_fire);
  a_walk_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active |-> (walk_seq == walk_next) && (walk_entry == walk_next[`IPN_PQ_ENTRY_W-1:0]));
  a_walk_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_underflow);
  a_walk_covers :
  assert property (@(posedge clk) disable iff (!rst_n) walk_left != 0 |-> walk_active);
  a_walk_end :
  assert property (@(posedge clk) disable iff (!rst_n) walk_active == (walk_seq != walk_end));
  a_walk_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_left != 0 |-> register_pending && register_walk && !send_empty);

  // A walk starts at an egress flush with register records queued, or takes up again when
  // an egress flush comes in its last stages
  a_walk_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && walk_active && !$past(walk_active) |->
      $past(egress_flush && ((register_ref != 0) || walk_busy)));

  // A reset of the ingress port ends the walk
  a_walk_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ingress_rst_n |=> !walk_active && !walk_fetch && !walk_loaded && (walk_seq == walk_end));

  // The walk or a record that comes in late writes a scratchpad only for a fresh entry, and
  // only if no egress reset has started since the walk read it or in the cycle it comes
  logic walk_keep_fetch;
  logic walk_keep_loaded;
  wire  walk_keep = walk_keep_loaded && !egress_start;

  always_ff @(posedge clk) begin
    walk_keep_fetch  <= fresh_ref[walk_entry] && !egress_start;
    walk_keep_loaded <= walk_keep_fetch && !egress_start;
  end

  a_scratchpad_kept_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && register_valid && scratch_offset(register_offset) |->
      $past(register_at_head || (walk_write && walk_keep) || (late_write && record_fresh)));

  // Head holds while the walk runs: a register write or ring at the head waits until the
  // walk has gone through every flushed entry, and a forwarded write waits while a register
  // write of a fresh entry that joined the walk is still to take effect
  a_walk_holds_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_busy |-> !register_at_head && !(retire_fire && (head_kind == `IPN_PREC_DOORBELL)));
  a_fresh_holds_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_waiting != 0 |-> !head_valid && !(retire_fire && (head_kind == `IPN_PREC_FORWARD)));

  // Nothing of the port is ahead of a record decided under records_clear
  a_records_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      records_clear |-> (sendable_ref == 0) && (walk_left == 0) && !register_valid &&
      !(rec_wr_valid && (rec_wr_kind != `IPN_PREC_SKIP)));

  // Receiver overflows
  // Every posted TLP without room that does not come from the one-way sender is owed 1 PH
  // and its data credits once every record allocated before it has left, by retirement or
  // by a drop. A retirement counts from the cycle after it, as in the queue's own counts.
  // Records are counted since reset, so an overflow is eligible once the records that left
  // reach the records allocated before it. Eligible overflows and released ones
  // are both a prefix in arrival order, so comparing sums is enough. A reset of the ingress
  // port clears them all.
  longint        arrived_total;
  longint        left_total;
  longint        owed_headers_total;
  longint        owed_data_total;
  longint        eligible_headers_total;
  longint        eligible_data_total;
  longint        released_headers_total;
  longint        released_data_total;
  longint        owed_mark      [$];
  longint        owed_data      [$];
  logic          decided_valid;
  logic          decided_lump;
  logic          decided_retire;
  longint        decided_retire_credits;
  logic          decided_settled;
  longint        group_headers;
  longint        group_data;
  logic          settled;
  logic          overflow_late;
  longint        overflow_credits;

  always_comb begin
    group_headers = 0;
    group_data    = 0;
    if (decided_valid && !decided_lump && release_valid) begin
      group_headers = longint'(release_ph) - (decided_retire ? 1 : 0);
      group_data    = longint'(release_pd) - (decided_retire ? decided_retire_credits : 0);
    end
  end

  assign settled = (eligible_headers_total == owed_headers_total) &&
      (released_headers_total + group_headers < owed_headers_total);

  always @(posedge clk) begin
    longint eligible_headers;
    longint eligible_data;
    if (!rst_n || flush) begin
      arrived_total          <= 0;
      left_total             <= 0;
      owed_headers_total     <= 0;
      owed_data_total        <= 0;
      eligible_headers_total <= 0;
      eligible_data_total    <= 0;
      released_headers_total <= 0;
      released_data_total    <= 0;
      owed_mark.delete();
      owed_data.delete();
    end else begin
      arrived_total <= arrived_total + ((alloc_valid && alloc_ok) ? 1 : 0);
      left_total <= left_total + (dropping ? longint'(entries_used) +
          ((alloc_valid && alloc_ok) ? 1 : 0) : (retire_counted ? 1 : 0));
      released_headers_total <= released_headers_total + group_headers;
      released_data_total <= released_data_total + group_data;

      // Overflows that became eligible with the records that left before this cycle
      eligible_headers = eligible_headers_total;
      eligible_data = eligible_data_total;
      while (owed_mark.size() != 0 && owed_mark[0] <= left_total) begin
        eligible_headers += 1;
        eligible_data += owed_data[0];
        void'(owed_mark.pop_front());
        void'(owed_data.pop_front());
      end
      eligible_headers_total <= eligible_headers;
      eligible_data_total <= eligible_data;

      if (overflow_late) begin
        owed_mark.push_back(arrived_total);
        owed_data.push_back(overflow_credits);
        owed_headers_total <= owed_headers_total + 1;
        owed_data_total <= owed_data_total + overflow_credits;
      end
    end
    overflow_late          <= rst_n && alloc_valid && !alloc_ok && !alloc_sender;
    overflow_credits       <= longint'(alloc_data_credits);
    decided_valid          <= rst_n && !flush;
    decided_lump           <= dropping;
    decided_retire         <= retire_fire;
    decided_retire_credits <= longint'(head_credits);
    decided_settled        <= rst_n && !flush && !dropping && settled;
  end

  // A release never takes back more of a retiring record than it holds
  a_overflow_release_sign :
  assert property (@(posedge clk) disable iff (!rst_n) group_headers >= 0 && group_data >= 0);

  // Overflow credits leave only behind every record allocated before them
  a_overflow_behind_records :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      released_headers_total + group_headers <= eligible_headers_total &&
      released_data_total + group_data <= eligible_data_total);

  // The groups hold exactly what is owed and not yet released
  a_overflow_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      longint'(overflow_headers_held) ==
      owed_headers_total - released_headers_total - group_headers &&
      longint'(overflow_data_held) == owed_data_total - released_data_total - group_data);

  // Once every overflow is eligible, some of them leave in each cycle until none is left
  a_overflow_progress :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      decided_settled |-> group_headers > 0 || group_data > 0);

  // The front group is the older, and no group waits for more records than the queue holds
  a_overflow_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!back_valid || front_valid) && (!front_valid || front_ahead <= entries_used) &&
      (!back_valid || (back_ahead <= entries_used && front_ahead <= back_ahead)));

endmodule

bind ipn_posted_queue ipn_posted_queue_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dropping             (dropping),
    .arrival_count        (arrival_count_reg),
    .retire_count         (retire_count_reg),
    .entries_used         (entries_used_reg),
    .rows_free            (rows_free_reg),
    .alloc_valid          (alloc_valid),
    .alloc_ok             (alloc_ok),
    .alloc_rows           (alloc_rows),
    .rec_wr_valid         (rec_wr_valid),
    .rec_fire             (rec_fire),
    .rec_wr_seq           (rec_wr_seq),
    .rec_wr_kind          (rec_wr_kind),
    .entry_written        (entry_written_reg),
    .fetch_fire           (fetch_fire),
    .fetch_entry          (fetch_entry),
    .fifo_count           (fifo_count_reg),
    .fetch_pending        (fetch_pending_reg),
    .pay_wr_valid         (pay_wr_valid),
    .pay_wr_row           (pay_wr_row),
    .pay_rd_en            (pay_rd_en),
    .pay_rd_row           (pay_rd_row),
    .head_valid           (head_valid),
    .head_present         (head_present),
    .head_seq             (head_seq_reg),
    .head_kind            (head_kind_reg),
    .retire_fire          (retire_fire),
    .head_retire          (head_retire),
    .head_discard         (head_discard),
    .head_started         (head_started),
    .release_valid        (release_valid),
    .release_ph           (release_retired ? retired_ph : quiet_ph),
    .release_pd           (release_retired ? retired_pd : quiet_pd),
    .head_credits         (head_credits_reg),
    .flush                (flush),
    .alloc_sender         (alloc_sender),
    .alloc_data_credits   (alloc_data_credits),
    .overflow_headers_held(u_overflow_groups.front_headers_reg + u_overflow_groups.back_headers_reg),
    .overflow_data_held   (u_overflow_groups.front_data_reg + u_overflow_groups.back_data_reg),
    .front_valid          (u_overflow_groups.front_valid_reg),
    .front_ahead          (u_overflow_groups.front_ahead_reg),
    .back_valid           (u_overflow_groups.back_valid_reg),
    .back_ahead           (u_overflow_groups.back_ahead_reg),
    .discard_valid        (discard_valid),
    .discard_count        (discard_count),
    .head_matches         (
        {head_seq_reg, head_row_reg, head_rec_reg, head_kind_reg, head_rows_reg, head_credits_reg}
        == {fifo_seq_reg[fifo_rd_ptr_reg], fifo_row_reg[fifo_rd_ptr_reg],
            fifo_rec_reg[fifo_rd_ptr_reg], fifo_kind_reg[fifo_rd_ptr_reg],
            fifo_rows_reg[fifo_rd_ptr_reg], fifo_credits_reg[fifo_rd_ptr_reg]}),
    .send_empty   (send_empty),
    .doorbell_valid(doorbell_valid),
    .alloc_fire   (alloc_fire),
    .rec_data     (rec_data),
    .head_rec     (head_rec_reg),
    .register_valid(register_valid),
    .register_offset(register_offset),
    .register_data(register_data),
    .register_be  (register_be),
    .register_pending(register_pending),
    .register_walk(register_walk),
    .records_clear(records_clear),
    .ingress_rst_n(ingress_rst_n),
    .rec_store    (rec_store),
    .walk_join    (walk_join),
    .header_rd_en (fetch_fire | walk_read),
    .header_rd_addr(walk_active_reg ? walk_entry : fetch_entry),
    .walk_active  (walk_active_reg),
    .walk_seq     (walk_seq_reg),
    .walk_end     (walk_end_reg),
    .walk_fetch   (walk_fetch_reg),
    .walk_loaded  (walk_loaded_reg),
    .walk_busy    (walk_busy),
    .walk_read    (walk_read),
    .walk_entry   (walk_entry),
    .register_at_head(register_at_head),
    .late_write   (late_write),
    .walk_write   (walk_write),
    .egress_rst_n (egress_rst_n),
    .entry_fresh  (entry_fresh_reg),
    .fetch_bypass (fetch_bypass),
    .fetch_seq    (fetch_seq_reg),
    .pending_seq  (pending_seq_reg),
    .fetch_rec    (fetch_rec)
);
