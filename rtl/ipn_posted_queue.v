// Posted queue of one direction: payload rows, header records and their retirement.
// The parser allocates an entry and rows at the start beat and writes payload rows, the
// translator later writes the record, and records retire in arrival order at the head.
// A prefetch stage reads written records ahead into a small FIFO, so skip and doorbell
// markers retire one per cycle and forwarded writes reach the egress without a bubble.
// A reset of either port drops every queued record at once, and returns their credits
// when the records came from the port that stays up. A receiver overflow has no entry, and
// its credits wait in ipn_overflow_groups until the records ahead of it have retired.
// After a reset of the egress port alone, a walk reads the flushed records once more and
// applies the ingress port's writes to its own registers among them, in arrival order,
// while records written after the flush reach the prefetch from the record write port.

`include "ipn_defs.vh"

module ipn_posted_queue (
    input wire clk,
    input wire rst_n,
    input wire ingress_rst_n,
    input wire egress_rst_n,

    input  wire                            alloc_valid,
    input  wire                            alloc_sender,
    input  wire [     `IPN_MAX_ROWS_W-1:0] alloc_rows,
    input  wire [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits,
    output wire                            alloc_ok,
    output wire [          `IPN_SEQ_W-1:0] alloc_seq,
    output wire [       `IPN_PQ_ROW_W-1:0] alloc_row,
    output wire [          `IPN_SEQ_W-1:0] arrival_count,

    input wire                     pay_wr_valid,
    input wire [`IPN_PQ_ROW_W-1:0] pay_wr_row,
    input wire [  `IPN_DATA_W-1:0] pay_wr_data,

    input wire                          rec_wr_valid,
    input wire [        `IPN_SEQ_W-1:0] rec_wr_seq,
    input wire [  `IPN_PREC_KIND_W-1:0] rec_wr_kind,
    input wire [       `IPN_ADDR_W-1:0] rec_wr_addr,
    input wire [        `IPN_LEN_W-1:0] rec_wr_length,
    input wire [         `IPN_BE_W-1:0] rec_wr_first_be,
    input wire [         `IPN_BE_W-1:0] rec_wr_last_be,
    input wire [         `IPN_TC_W-1:0] rec_wr_tc,
    input wire [       `IPN_ATTR_W-1:0] rec_wr_attr,
    input wire [`IPN_BAR0_OFFSET_W-3:0] rec_wr_offset,

    output wire                     head_valid,
    output wire [   `IPN_SEQ_W-1:0] head_seq,
    output wire [  `IPN_ADDR_W-1:0] head_addr,
    output wire [   `IPN_LEN_W-1:0] head_length,
    output wire [    `IPN_BE_W-1:0] head_first_be,
    output wire [    `IPN_BE_W-1:0] head_last_be,
    output wire [    `IPN_TC_W-1:0] head_tc,
    output wire [  `IPN_ATTR_W-1:0] head_attr,
    output wire [`IPN_PQ_ROW_W-1:0] head_row,
    input  wire                     head_retire,
    // A discarded write retires like any other. The flag is only watched by the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     head_discard,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     head_started,
    output wire                     flush,

    input  wire                     pay_rd_en,
    input  wire [`IPN_PQ_ROW_W-1:0] pay_rd_row,
    output wire [  `IPN_DATA_W-1:0] pay_rd_data,

    output wire [`IPN_SEQ_W-1:0] retire_count,

    output wire                       release_valid,
    output wire                       release_retired,
    output wire [ `IPN_REL_HDR_W-1:0] retired_ph,
    output wire [`IPN_REL_DATA_W-1:0] retired_pd,
    output wire [ `IPN_REL_HDR_W-1:0] quiet_ph,
    output wire [`IPN_REL_DATA_W-1:0] quiet_pd,

    output wire       discard_valid,
    output wire [6:0] discard_count,
    output wire       discard_cause_egress,

    output wire                      doorbell_valid,
    output wire [`IPN_DOORBELLS-1:0] doorbell_bits,

    output wire                          register_valid,
    output wire [`IPN_BAR0_OFFSET_W-3:0] register_offset,
    output wire [                  63:0] register_data,
    output wire [                   7:0] register_be,
    output wire                          register_pending,
    output wire                          register_walk,

    output wire records_clear,
    output wire send_empty
);

  localparam integer Entries = `IPN_PQ_ENTRIES;
  localparam integer EntryWidth = `IPN_PQ_ENTRY_W;
  localparam integer Rows = `IPN_PQ_ROWS;
  localparam integer FieldsWidth = 2 * `IPN_BE_W + `IPN_TC_W + `IPN_ATTR_W;
  localparam integer OffsetWidth = `IPN_BAR0_OFFSET_W - 2;
  localparam integer RecordWidth = OffsetWidth + `IPN_ADDR_W + `IPN_LEN_W + FieldsWidth;
  localparam integer Prefetch = 4;
  localparam integer PrefetchLimit = 3;
  localparam integer PrefetchPtrWidth = $clog2(Prefetch);
  localparam integer PrefetchCountWidth = PrefetchPtrWidth + 1;
  localparam reg [PrefetchPtrWidth-1:0] PrefetchStep = 1;
  localparam integer RowsAll = `IPN_PQ_ROWS;
  localparam integer CreditSumWidth = `IPN_DATA_CRED_W;
  localparam integer RowsPad = `IPN_PQ_ROW_W + 1 - `IPN_MAX_ROWS_W;
  localparam integer CreditPad = CreditSumWidth - `IPN_TLP_DATA_CRED_W;
  localparam reg [`IPN_REL_HDR_W-1:0] OneReleaseHeader = 1;

  // Record layout in the header RAM
  localparam integer RecAttrLsb = 0;
  localparam integer RecTcLsb = RecAttrLsb + `IPN_ATTR_W;
  localparam integer RecLastBeLsb = RecTcLsb + `IPN_TC_W;
  localparam integer RecFirstBeLsb = RecLastBeLsb + `IPN_BE_W;
  localparam integer RecLengthLsb = RecFirstBeLsb + `IPN_BE_W;
  localparam integer RecAddrLsb = RecLengthLsb + `IPN_LEN_W;
  localparam integer RecOffsetLsb = RecAddrLsb + `IPN_ADDR_W;

  integer index;

  // Reset flush
  // The parser allocates one cycle after the start beat, so an egress reset flushes for
  // one more cycle to catch a write whose start beat came in the last cycle of the reset.
  wire dropping;
  reg egress_reset_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_reset_seen_reg <= 1'b0;
    end else begin
      egress_reset_seen_reg <= ~egress_rst_n;
    end
  end

  assign dropping = ~ingress_rst_n | ~egress_rst_n | egress_reset_seen_reg;
  assign flush    = ~ingress_rst_n;

  // First cycle of a reset of the egress port, and the cycle after it, in which the
  // parser allocates for a start beat of that first cycle
  wire egress_reset_start;
  reg  egress_reset_start_late_reg;

  assign egress_reset_start = ~egress_rst_n & ~egress_reset_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_reset_start_late_reg <= 1'b0;
    end else begin
      egress_reset_start_late_reg <= egress_reset_start;
    end
  end

  // Occupancy
  reg  [          `IPN_SEQ_W-1:0] arrival_count_reg;
  reg  [          `IPN_SEQ_W-1:0] arrival_count_next;
  reg  [          `IPN_SEQ_W-1:0] retire_count_reg;
  reg  [          `IPN_SEQ_W-1:0] retire_count_next;
  reg  [            EntryWidth:0] entries_used_reg;
  reg  [            EntryWidth:0] entries_used_next;
  reg  [       `IPN_PQ_ROW_W-1:0] row_alloc_reg;
  reg  [       `IPN_PQ_ROW_W-1:0] row_alloc_next;
  reg  [         `IPN_PQ_ROW_W:0] rows_free_reg;
  reg  [         `IPN_PQ_ROW_W:0] rows_free_next;
  reg  [      CreditSumWidth-1:0] queued_credits_reg;
  reg  [      CreditSumWidth-1:0] queued_credits_next;

  // Side arrays in flops
  reg  [     `IPN_MAX_ROWS_W-1:0] entry_rows_reg      [0:Entries-1];
  reg  [`IPN_TLP_DATA_CRED_W-1:0] entry_credits_reg   [0:Entries-1];
  reg  [    `IPN_PREC_KIND_W-1:0] entry_kind_reg      [0:Entries-1];
  reg  [             Entries-1:0] entry_written_reg;
  // Allocated after the first cycle of the last reset of the egress port, so a scratchpad
  // write of the entry had nothing of its port ahead of it toward that port
  reg  [             Entries-1:0] entry_fresh_reg;

  wire                            alloc_fire;
  wire [          EntryWidth-1:0] alloc_entry;

  assign alloc_ok = !entries_used_reg[EntryWidth] &&
      (rows_free_reg >= {{RowsPad{1'b0}}, alloc_rows});
  assign alloc_seq = arrival_count_reg;
  assign alloc_row = row_alloc_reg;
  assign alloc_fire = alloc_valid & alloc_ok;
  assign alloc_entry = arrival_count_reg[EntryWidth-1:0];
  assign arrival_count = arrival_count_reg;
  assign retire_count = retire_count_reg;

  // Record writes
  wire [ `IPN_SEQ_W-1:0] rec_offset;
  wire                   rec_live;
  wire                   rec_fire;
  wire                   rec_store;
  wire [RecordWidth-1:0] rec_data;

  // Walk of the records flushed by an egress reset
  reg                    walk_active_reg;
  reg  [ `IPN_SEQ_W-1:0] walk_seq_reg;
  wire [ EntryWidth-1:0] walk_entry;
  wire                   walk_read;
  wire                   walk_join;
  wire                   walk_busy;
  reg                    walk_fresh_reg;

  assign walk_entry = walk_seq_reg[EntryWidth-1:0];

  assign rec_offset = rec_wr_seq - retire_count_reg;
  assign rec_live = rec_offset < {1'b0, entries_used_reg};
  assign rec_fire = rec_wr_valid & rec_live & ~dropping;
  assign rec_store = rec_fire | walk_join;
  assign rec_data = {
    rec_wr_offset,
    rec_wr_addr,
    rec_wr_length,
    rec_wr_first_be,
    rec_wr_last_be,
    rec_wr_tc,
    rec_wr_attr
  };

  // Prefetch of written records
  reg  [          `IPN_SEQ_W-1:0] fetch_seq_reg;
  reg  [       `IPN_PQ_ROW_W-1:0] fetch_row_reg;
  reg                             fetch_pending_reg;
  reg  [          `IPN_SEQ_W-1:0] pending_seq_reg;
  reg  [       `IPN_PQ_ROW_W-1:0] pending_row_reg;
  wire [          EntryWidth-1:0] fetch_entry;
  wire                            fetch_fire;
  wire [         RecordWidth-1:0] rec_rd_data;

  reg  [          `IPN_SEQ_W-1:0] fifo_seq_reg      [0:Prefetch-1];
  reg  [       `IPN_PQ_ROW_W-1:0] fifo_row_reg      [0:Prefetch-1];
  reg  [         RecordWidth-1:0] fifo_rec_reg      [0:Prefetch-1];
  reg  [    `IPN_PREC_KIND_W-1:0] fifo_kind_reg     [0:Prefetch-1];
  reg  [     `IPN_MAX_ROWS_W-1:0] fifo_rows_reg     [0:Prefetch-1];
  reg  [`IPN_TLP_DATA_CRED_W-1:0] fifo_credits_reg  [0:Prefetch-1];
  reg  [    PrefetchPtrWidth-1:0] fifo_wr_ptr_reg;
  reg  [    PrefetchPtrWidth-1:0] fifo_rd_ptr_reg;
  reg  [  PrefetchCountWidth-1:0] fifo_count_reg;

  reg  [          `IPN_SEQ_W-1:0] head_seq_reg;
  reg  [       `IPN_PQ_ROW_W-1:0] head_row_reg;
  reg  [         RecordWidth-1:0] head_rec_reg;
  reg  [    `IPN_PREC_KIND_W-1:0] head_kind_reg;
  reg  [     `IPN_MAX_ROWS_W-1:0] head_rows_reg;
  reg  [`IPN_TLP_DATA_CRED_W-1:0] head_credits_reg;
  wire [    `IPN_PREC_KIND_W-1:0] head_kind;
  wire                            head_present;
  wire                            retire_fire;
  wire [         RecordWidth-1:0] head_rec;

  // While the walk holds the header RAM's read port, the prefetch takes a record from the
  // write port in the cycle it is written, once it has fetched every record before it
  wire                            fetch_room;
  wire                            fetch_bypass;
  wire                            fetch_take;
  reg                             fetch_bypass_reg;
  reg  [         RecordWidth-1:0] bypass_rec_reg;
  wire [         RecordWidth-1:0] fetch_rec;

  assign fetch_entry = fetch_seq_reg[EntryWidth-1:0];
  assign fetch_room = ({1'b0, fifo_count_reg} + {{PrefetchCountWidth{1'b0}}, fetch_pending_reg}) <
      PrefetchLimit[PrefetchCountWidth:0];
  assign fetch_fire = (fetch_seq_reg != arrival_count_reg) && entry_written_reg[fetch_entry] &&
      fetch_room && !dropping && !walk_active_reg;
  assign fetch_bypass = walk_active_reg && rec_fire && (rec_wr_seq == fetch_seq_reg) && fetch_room;
  assign fetch_take = fetch_fire || fetch_bypass;
  assign fetch_rec = fetch_bypass_reg ? bypass_rec_reg : rec_rd_data;

  assign head_present = fifo_count_reg != 0;
  assign head_rec = head_rec_reg;
  assign head_kind = head_kind_reg;

  // While the walk runs, a register write or ring at the head waits for it, and so does a
  // forwarded write while the walk holds a register write whose start beat came after the
  // first cycle of the reset, so that none passes an earlier register write of its port
  wire head_forward_held;
  wire head_held;

  assign head_forward_held = walk_busy && walk_fresh_reg;
  assign head_held = head_forward_held || (walk_busy && ((head_kind == `IPN_PREC_REGISTER) ||
      (head_kind == `IPN_PREC_DOORBELL)));

  // Markers retire on their own, forwarded writes when the egress says so
  assign retire_fire = head_present && !dropping && !head_held &&
      ((head_kind != `IPN_PREC_FORWARD) || head_retire);

  assign head_valid = head_present && (head_kind == `IPN_PREC_FORWARD) && !head_forward_held;
  assign head_seq = head_seq_reg;
  assign head_row = head_row_reg;
  assign head_addr = head_rec[RecAddrLsb+:`IPN_ADDR_W];
  assign head_length = head_rec[RecLengthLsb+:`IPN_LEN_W];
  assign head_first_be = head_rec[RecFirstBeLsb+:`IPN_BE_W];
  assign head_last_be = head_rec[RecLastBeLsb+:`IPN_BE_W];
  assign head_tc = head_rec[RecTcLsb+:`IPN_TC_W];
  assign head_attr = head_rec[RecAttrLsb+:`IPN_ATTR_W];

  // RAMs
  ipn_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(RecordWidth)
  ) u_header_ram (
      .clk    (clk),
      .wr_en  (rec_store),
      .wr_addr(rec_wr_seq[EntryWidth-1:0]),
      .wr_data(rec_data),
      .rd_en  (fetch_fire | walk_read),
      .rd_addr(walk_active_reg ? walk_entry : fetch_entry),
      .rd_data(rec_rd_data)
  );

  ipn_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(`IPN_DATA_W)
  ) u_payload_ram (
      .clk    (clk),
      .wr_en  (pay_wr_valid),
      .wr_addr(pay_wr_row),
      .wr_data(pay_wr_data),
      .rd_en  (pay_rd_en),
      .rd_addr(pay_rd_row),
      .rd_data(pay_rd_data)
  );

  // Retirement and drop bookkeeping
  // The credit sum takes allocations and retirements a cycle late, from registers, because
  // both come late in their cycle (the parser's decode, and TX ready through the builder
  // and the arbiter). A lump adds the allocation of its own cycle last, as a select
  // between two sums, so the allocation's grant stays off the adder. A record that retired
  // in the cycle before is still in the entry count, and the lump leaves it out, because
  // its credits go back with the retirement.
  wire [EntryWidth:0] dropped_count;
  wire [CreditSumWidth-1:0] dropped_credits;
  wire [`IPN_MAX_ROWS_W-1:0] retire_rows;
  wire [`IPN_TLP_DATA_CRED_W-1:0] retire_credits;
  reg alloc_late_reg;
  reg [`IPN_TLP_DATA_CRED_W-1:0] alloc_late_credits_reg;
  reg retire_late_reg;
  reg [`IPN_TLP_DATA_CRED_W-1:0] retire_late_credits_reg;
  wire [CreditSumWidth-1:0] held_credits;
  wire [CreditSumWidth-1:0] held_with_alloc;

  assign dropped_count = entries_used_reg + {{EntryWidth{1'b0}}, alloc_fire} -
      {{EntryWidth{1'b0}}, retire_late_reg};
  assign retire_rows = head_rows_reg;
  assign retire_credits = head_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_late_reg          <= 1'b0;
      alloc_late_credits_reg  <= 0;
      retire_late_reg         <= 1'b0;
      retire_late_credits_reg <= 0;
    end else begin
      alloc_late_reg          <= alloc_fire && !dropping;
      alloc_late_credits_reg  <= alloc_data_credits;
      retire_late_reg         <= retire_fire;
      retire_late_credits_reg <= retire_credits;
    end
  end

  assign held_credits = queued_credits_reg +
      (alloc_late_reg ? {{CreditPad{1'b0}}, alloc_late_credits_reg} : 0) -
      (retire_late_reg ? {{CreditPad{1'b0}}, retire_late_credits_reg} : 0);
  assign held_with_alloc = held_credits + {{CreditPad{1'b0}}, alloc_data_credits};
  assign dropped_credits = alloc_fire ? held_with_alloc : held_credits;

  // The rows and the entry of a retired record come back a cycle late as well, and the
  // retire count and the overflow groups see the retirement then too, because it hangs on
  // TX ready and an input port must not drive these counters. An entry or a row freed late
  // only refuses room a cycle longer, and the credits of the record are released later than
  // that. A stamp waits one cycle longer for its last write.
  reg [`IPN_MAX_ROWS_W-1:0] retire_late_rows_reg;

  always @(posedge clk) begin
    retire_late_rows_reg <= retire_rows;
  end

  always @* begin
    arrival_count_next = arrival_count_reg + {{(`IPN_SEQ_W - 1) {1'b0}}, alloc_fire};
    row_alloc_next = row_alloc_reg +
        (alloc_fire ? {{(`IPN_PQ_ROW_W - `IPN_MAX_ROWS_W) {1'b0}}, alloc_rows} : 0);
    retire_count_next = retire_count_reg;
    entries_used_next = entries_used_reg;
    rows_free_next = rows_free_reg;
    queued_credits_next = queued_credits_reg;

    if (dropping) begin
      retire_count_next   = arrival_count_next;
      entries_used_next   = 0;
      rows_free_next      = RowsAll[`IPN_PQ_ROW_W:0];
      queued_credits_next = 0;
    end else begin
      retire_count_next = retire_count_reg + {{(`IPN_SEQ_W - 1) {1'b0}}, retire_late_reg};
      entries_used_next = entries_used_reg + {{EntryWidth{1'b0}}, alloc_fire} -
          {{EntryWidth{1'b0}}, retire_late_reg};
      rows_free_next = rows_free_reg - (alloc_fire ? {{RowsPad{1'b0}}, alloc_rows} : 0) +
          (retire_late_reg ? {{RowsPad{1'b0}}, retire_late_rows_reg} : 0);
      queued_credits_next = held_credits;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_count_reg  <= 0;
      retire_count_reg   <= 0;
      entries_used_reg   <= 0;
      row_alloc_reg      <= 0;
      rows_free_reg      <= RowsAll[`IPN_PQ_ROW_W:0];
      queued_credits_reg <= 0;
    end else begin
      arrival_count_reg  <= arrival_count_next;
      retire_count_reg   <= retire_count_next;
      entries_used_reg   <= entries_used_next;
      row_alloc_reg      <= row_alloc_next;
      rows_free_reg      <= rows_free_next;
      queued_credits_reg <= queued_credits_next;
    end
  end

  // Side arrays
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_written_reg <= 0;
      entry_fresh_reg   <= 0;
      for (index = 0; index < Entries; index = index + 1) begin
        entry_rows_reg[index]    <= 0;
        entry_credits_reg[index] <= 0;
        entry_kind_reg[index]    <= `IPN_PREC_SKIP;
      end
    end else begin
      if (alloc_fire) begin
        entry_rows_reg[alloc_entry]    <= alloc_rows;
        entry_credits_reg[alloc_entry] <= alloc_data_credits;
        entry_written_reg[alloc_entry] <= 1'b0;
      end
      if (rec_store) begin
        entry_kind_reg[rec_wr_seq[EntryWidth-1:0]]    <= rec_wr_kind;
        entry_written_reg[rec_wr_seq[EntryWidth-1:0]] <= 1'b1;
      end
      if (egress_reset_start) begin
        entry_fresh_reg <= 0;
      end else if (alloc_fire) begin
        entry_fresh_reg[alloc_entry] <= ~egress_reset_start_late_reg;
      end
    end
  end

  // Prefetch pointer and FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_seq_reg     <= 0;
      fetch_row_reg     <= 0;
      fetch_pending_reg <= 1'b0;
      pending_seq_reg   <= 0;
      pending_row_reg   <= 0;
      fifo_wr_ptr_reg   <= 0;
      fifo_rd_ptr_reg   <= 0;
      fifo_count_reg    <= 0;
    end else if (dropping) begin
      fetch_seq_reg     <= arrival_count_next;
      fetch_row_reg     <= row_alloc_next;
      fetch_pending_reg <= 1'b0;
      fifo_wr_ptr_reg   <= 0;
      fifo_rd_ptr_reg   <= 0;
      fifo_count_reg    <= 0;
    end else begin
      fetch_pending_reg <= fetch_take;
      if (fetch_take) begin
        fetch_seq_reg <= fetch_seq_reg + 1'b1;
        fetch_row_reg <= fetch_row_reg +
            {{(`IPN_PQ_ROW_W - `IPN_MAX_ROWS_W) {1'b0}}, entry_rows_reg[fetch_entry]};
        pending_seq_reg <= fetch_seq_reg;
        pending_row_reg <= fetch_row_reg;
      end
      if (fetch_pending_reg) begin
        fifo_wr_ptr_reg <= fifo_wr_ptr_reg + PrefetchStep;
      end
      if (retire_fire) begin
        fifo_rd_ptr_reg <= fifo_rd_ptr_reg + PrefetchStep;
      end
      fifo_count_reg <= fifo_count_reg + {{PrefetchPtrWidth{1'b0}}, fetch_pending_reg} -
          {{PrefetchPtrWidth{1'b0}}, retire_fire};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_bypass_reg <= 1'b0;
    end else begin
      fetch_bypass_reg <= fetch_bypass;
    end
  end

  always @(posedge clk) begin
    if (fetch_bypass) begin
      bypass_rec_reg <= rec_data;
    end
  end

  always @(posedge clk) begin
    if (fetch_pending_reg) begin
      fifo_seq_reg[fifo_wr_ptr_reg] <= pending_seq_reg;
      fifo_row_reg[fifo_wr_ptr_reg] <= pending_row_reg;
      fifo_rec_reg[fifo_wr_ptr_reg] <= fetch_rec;
      // The side fields ride along, so the head needs no lookup into the 64 entries
      fifo_kind_reg[fifo_wr_ptr_reg] <= entry_kind_reg[pending_seq_reg[EntryWidth-1:0]];
      fifo_rows_reg[fifo_wr_ptr_reg] <= entry_rows_reg[pending_seq_reg[EntryWidth-1:0]];
      fifo_credits_reg[fifo_wr_ptr_reg] <= entry_credits_reg[pending_seq_reg[EntryWidth-1:0]];
    end
  end

  // Head register
  // The head entry is held in registers of its own, so the egress split starts from flops
  // rather than from the FIFO's read mux. A retirement loads the entry behind the head, and
  // a FIFO that empties takes the entry written in the same cycle. Both loads are formed
  // ahead of the retirement, which comes late through the builder and the arbiter and only
  // picks one of them in front of the registers.
  wire [PrefetchPtrWidth-1:0] fifo_behind_ptr = fifo_rd_ptr_reg + PrefetchStep;
  wire [EntryWidth-1:0] pending_entry = pending_seq_reg[EntryWidth-1:0];
  wire fifo_empty = fifo_count_reg == 0;
  wire fifo_last = fifo_count_reg == 1;

  wire [`IPN_PREC_KIND_W-1:0] kind_retired;
  wire [`IPN_PREC_KIND_W-1:0] kind_kept;
  wire [`IPN_SEQ_W-1:0] seq_retired;
  wire [`IPN_SEQ_W-1:0] seq_kept;
  wire [`IPN_PQ_ROW_W-1:0] row_retired;
  wire [`IPN_PQ_ROW_W-1:0] row_kept;
  wire [RecordWidth-1:0] rec_retired;
  wire [RecordWidth-1:0] rec_kept;
  wire [`IPN_MAX_ROWS_W-1:0] rows_retired;
  wire [`IPN_MAX_ROWS_W-1:0] rows_kept;
  wire [`IPN_TLP_DATA_CRED_W-1:0] credits_retired;
  wire [`IPN_TLP_DATA_CRED_W-1:0] credits_kept;

  assign kind_retired = fifo_last ? entry_kind_reg[pending_entry] : fifo_kind_reg[fifo_behind_ptr];
  assign kind_kept = fifo_empty ? entry_kind_reg[pending_entry] : head_kind_reg;
  assign seq_retired = fifo_last ? pending_seq_reg : fifo_seq_reg[fifo_behind_ptr];
  assign seq_kept = fifo_empty ? pending_seq_reg : head_seq_reg;
  assign row_retired = fifo_last ? pending_row_reg : fifo_row_reg[fifo_behind_ptr];
  assign row_kept = fifo_empty ? pending_row_reg : head_row_reg;
  assign rec_retired = fifo_last ? fetch_rec : fifo_rec_reg[fifo_behind_ptr];
  assign rec_kept = fifo_empty ? fetch_rec : head_rec_reg;
  assign rows_retired = fifo_last ? entry_rows_reg[pending_entry] : fifo_rows_reg[fifo_behind_ptr];
  assign rows_kept = fifo_empty ? entry_rows_reg[pending_entry] : head_rows_reg;
  assign credits_retired = fifo_last ? entry_credits_reg[pending_entry] :
      fifo_credits_reg[fifo_behind_ptr];
  assign credits_kept = fifo_empty ? entry_credits_reg[pending_entry] : head_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_kind_reg <= `IPN_PREC_SKIP;
    end else begin
      head_kind_reg <= retire_fire ? kind_retired : kind_kept;
    end
  end

  always @(posedge clk) begin
    head_seq_reg     <= retire_fire ? seq_retired : seq_kept;
    head_row_reg     <= retire_fire ? row_retired : row_kept;
    head_rec_reg     <= retire_fire ? rec_retired : rec_kept;
    head_rows_reg    <= retire_fire ? rows_retired : rows_kept;
    head_credits_reg <= retire_fire ? credits_retired : credits_kept;
  end

  // Receiver overflows
  // The sender's TLPs without room stay out of the groups, as only the pacer returns the
  // sender's credits.
  wire overflow_fire;
  reg  overflow_late_reg;

  assign overflow_fire = alloc_valid & ~alloc_ok & ~alloc_sender;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_late_reg <= 1'b0;
    end else begin
      overflow_late_reg <= overflow_fire;
    end
  end

  wire                       overflow_due;
  wire [ `IPN_REL_HDR_W-1:0] share_headers;
  wire [`IPN_REL_DATA_W-1:0] share_data;

  ipn_overflow_groups u_overflow_groups (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .dropping        (dropping),
      .overflow_valid  (overflow_late_reg),
      .overflow_credits(alloc_late_credits_reg),
      .queued_records  (entries_used_reg),
      .retire          (retire_late_reg),
      .due             (overflow_due),
      .share_headers   (share_headers),
      .share_data      (share_data)
  );

  // The overflow share, with and without the record retiring beside it
  wire [ `IPN_REL_HDR_W-1:0] share_headers_with_record;
  wire [`IPN_REL_DATA_W-1:0] share_data_with_record;
  wire [ `IPN_REL_HDR_W-1:0] retire_headers_next;
  wire [`IPN_REL_DATA_W-1:0] retire_data_next;
  wire [ `IPN_REL_HDR_W-1:0] quiet_headers_next;
  wire [`IPN_REL_DATA_W-1:0] quiet_data_next;

  assign share_headers_with_record = share_headers + OneReleaseHeader;

  // Credit releases, discard reports and doorbells
  reg                        release_valid_reg;
  reg                        release_retired_reg;
  reg  [ `IPN_REL_HDR_W-1:0] retired_ph_reg;
  reg  [`IPN_REL_DATA_W-1:0] retired_pd_reg;
  reg  [ `IPN_REL_HDR_W-1:0] quiet_ph_reg;
  reg  [`IPN_REL_DATA_W-1:0] quiet_pd_reg;
  reg                        discard_valid_reg;
  reg  [                6:0] discard_count_reg;
  reg                        discard_cause_egress_reg;
  reg                        doorbell_valid_reg;
  reg  [ `IPN_DOORBELLS-1:0] doorbell_bits_reg;

  wire                       dropped_any;
  wire [ `IPN_REL_HDR_W-1:0] dropped_headers;
  wire [`IPN_REL_DATA_W-1:0] retire_release;
  wire [`IPN_REL_DATA_W-1:0] dropped_credits_clipped;

  // Sendable records
  // Forward records and doorbell markers that have been written and not yet retired. Skip
  // records do not count, and entries still waiting for their record count only once it
  // arrives, so a stream of refused writes cannot hold the one-way entry. The register takes
  // a retirement a cycle late, because the retirement hangs on TX ready, and the count
  // subtracts the one still on its way.
  reg  [       EntryWidth:0] sendable_count_reg;
  reg                        sendable_retired_reg;
  wire                       rec_sendable;
  wire                       head_sendable;
  wire                       sendable_written;
  wire                       sendable_retired;
  wire [       EntryWidth:0] sendable_count;

  assign rec_sendable = (rec_wr_kind == `IPN_PREC_FORWARD) || (rec_wr_kind == `IPN_PREC_DOORBELL);
  assign head_sendable = (head_kind == `IPN_PREC_FORWARD) || (head_kind == `IPN_PREC_DOORBELL);
  assign sendable_written = rec_fire && rec_sendable;
  assign sendable_retired = retire_fire && head_sendable;
  assign sendable_count = sendable_count_reg - {{EntryWidth{1'b0}}, sendable_retired_reg};

  always @(posedge clk) begin
    if (!rst_n || dropping) begin
      sendable_count_reg   <= 0;
      sendable_retired_reg <= 1'b0;
    end else begin
      sendable_count_reg <= sendable_count_reg + {{EntryWidth{1'b0}}, sendable_written} -
          {{EntryWidth{1'b0}}, sendable_retired_reg};
      sendable_retired_reg <= sendable_retired;
    end
  end

  // Register records
  // BAR0 register writes of the ingress port, applied to its registers as they retire. They
  // count in send_empty, but a reset discards them without a trace, so they stay out of the
  // sendable count. Every write leaves through one output register, which keeps the retire
  // pointer and the head off the register decode of the port.
  localparam integer ScratchFirstDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;
  localparam integer ScratchLastDw = ScratchFirstDw + `IPN_SCRATCHPADS - 1;

  reg  [EntryWidth:0] register_count_reg;
  reg                 register_retired_reg;
  wire                register_record;
  wire                register_written;
  wire                register_at_head;
  wire [EntryWidth:0] registers_queued;

  assign register_record = rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER);
  assign register_written = rec_fire && (rec_wr_kind == `IPN_PREC_REGISTER);
  assign register_at_head = head_present && !dropping && !head_held &&
      (head_kind == `IPN_PREC_REGISTER);
  assign registers_queued = register_count_reg - {{EntryWidth{1'b0}}, register_retired_reg};

  always @(posedge clk) begin
    if (!rst_n || dropping) begin
      register_count_reg   <= 0;
      register_retired_reg <= 1'b0;
    end else begin
      register_count_reg <= register_count_reg + {{EntryWidth{1'b0}}, register_written} -
          {{EntryWidth{1'b0}}, register_retired_reg};
      register_retired_reg <= register_at_head;
    end
  end

  // Walk after an egress reset
  // The data ahead went toward the reset port, but the writer's own registers must still
  // see its writes. At the first cycle of the flush the walk starts at the oldest record
  // that had not retired and reads the header RAM at one entry per cycle, up to the last
  // entry the flush took, while the prefetch takes new records from the write port. Records
  // that the translator writes for flushed entries are stored as usual while the walk runs,
  // so it meets them in order. The flushed entries can be allocated again meanwhile, but the
  // walk keeps pace with the allocations, since it had at most 64 entries ahead of the first
  // one, and a record always comes before its entry is allocated again. A flush in the
  // walk's last cycles, or during it, moves the end further.
  wire                   egress_flush;
  wire                   walk_start;
  wire                   walking;
  wire                   late_record_any;
  wire                   walk_read_register;
  wire [ `IPN_SEQ_W-1:0] walk_seq_next;
  wire [ `IPN_SEQ_W-1:0] walk_end_next;
  reg  [ `IPN_SEQ_W-1:0] walk_end_reg;
  reg                    walk_fetch_reg;
  reg                    walk_loaded_reg;
  reg  [OffsetWidth-1:0] walk_offset_reg;
  reg  [           63:0] walk_data_reg;
  reg  [            7:0] walk_be_reg;
  reg                    walk_keep_fetch_reg;
  reg                    walk_keep_reg;
  wire                   walk_write;
  wire                   late_fresh;

  assign egress_flush = dropping && ingress_rst_n;
  assign walk_start = egress_flush && !walk_active_reg && (registers_queued != 0);
  assign walk_busy = walk_active_reg || walk_fetch_reg || walk_loaded_reg;
  assign walking = walk_busy || walk_start;

  // A record of a flushed entry: it arrives while the queue drops or behind the retire
  // pointer. A port in reset writes no records, so a late one always follows an egress flush.
  assign late_record_any = rec_wr_valid && ingress_rst_n && (dropping || rec_offset[`IPN_SEQ_W-1]);
  assign walk_join = late_record_any && walking;
  assign late_fresh = entry_fresh_reg[rec_wr_seq[EntryWidth-1:0]] && !egress_reset_start;

  assign walk_read = walk_active_reg && entry_written_reg[walk_entry];
  assign walk_read_register = walk_read && (entry_kind_reg[walk_entry] == `IPN_PREC_REGISTER);

  assign walk_seq_next = walk_start ?
      retire_count_reg + {{(`IPN_SEQ_W - 1) {1'b0}}, retire_late_reg} :
      walk_seq_reg + {{(`IPN_SEQ_W - 1) {1'b0}}, walk_read};
  assign walk_end_next = (egress_flush && walking) ? arrival_count_next : walk_end_reg;

  always @(posedge clk) begin
    if (!rst_n || !ingress_rst_n) begin
      walk_active_reg <= 1'b0;
      walk_seq_reg    <= 0;
      walk_end_reg    <= 0;
      walk_fetch_reg  <= 1'b0;
      walk_loaded_reg <= 1'b0;
      walk_fresh_reg  <= 1'b0;
    end else begin
      walk_active_reg <= (walk_active_reg || walk_start || (egress_flush && walk_busy)) &&
          (walk_seq_next != walk_end_next);
      walk_seq_reg <= walk_seq_next;
      walk_end_reg <= walk_end_next;
      walk_fetch_reg <= walk_read_register;
      walk_loaded_reg <= walk_fetch_reg;
      walk_fresh_reg <= (walk_fresh_reg && walk_busy) ||
          (walk_join && (rec_wr_kind == `IPN_PREC_REGISTER) && late_fresh);
    end
  end

  // A scratchpad write is kept when its entry was allocated after the first cycle of the
  // last reset of the egress port and no further reset has started since
  always @(posedge clk) begin
    walk_keep_fetch_reg <= entry_fresh_reg[walk_entry] && !egress_reset_start;
    walk_keep_reg <= walk_keep_fetch_reg && !egress_reset_start;
  end

  always @(posedge clk) begin
    if (walk_fetch_reg) begin
      walk_offset_reg <= rec_rd_data[RecOffsetLsb+:OffsetWidth];
      walk_data_reg <= rec_rd_data[RecAddrLsb+:`IPN_ADDR_W];
      walk_be_reg <= {rec_rd_data[RecLastBeLsb+:`IPN_BE_W], rec_rd_data[RecFirstBeLsb+:`IPN_BE_W]};
    end
  end

  // A scratchpad write that waited when a reset started is discarded, since the data written
  // ahead of it is gone, and a reset of the ingress port discards what the walk still holds
  assign walk_write = walk_loaded_reg && ingress_rst_n &&
      (!((walk_offset_reg >= ScratchFirstDw[OffsetWidth-1:0]) &&
         (walk_offset_reg <= ScratchLastDw[OffsetWidth-1:0])) ||
       (walk_keep_reg && !egress_reset_start));

  // A late record that finds no walk has no register record left ahead of it
  wire late_register;
  wire late_scratch;
  wire late_write;

  assign late_register = late_record_any && !walking && (rec_wr_kind == `IPN_PREC_REGISTER);
  assign late_scratch = (rec_wr_offset >= ScratchFirstDw[OffsetWidth-1:0]) &&
      (rec_wr_offset <= ScratchLastDw[OffsetWidth-1:0]);
  assign late_write = late_register && (!late_scratch || late_fresh);

  // Output register
  reg                   register_valid_reg;
  reg                   register_done_reg;
  reg [OffsetWidth-1:0] register_offset_reg;
  reg [           63:0] register_data_reg;
  reg [            7:0] register_be_reg;

  // A write that retired before the ingress port's reset still leaves, because the
  // scratchpads keep their state across a port reset
  always @(posedge clk) begin
    if (!rst_n) begin
      register_valid_reg <= 1'b0;
      register_done_reg  <= 1'b0;
    end else begin
      register_valid_reg <= register_at_head || late_write || walk_write;
      register_done_reg  <= register_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (walk_loaded_reg) begin
      register_offset_reg <= walk_offset_reg;
      register_data_reg   <= walk_data_reg;
      register_be_reg     <= walk_be_reg;
    end else if (late_register) begin
      register_offset_reg <= rec_wr_offset;
      register_data_reg   <= rec_wr_addr;
      register_be_reg     <= {rec_wr_last_be, rec_wr_first_be};
    end else begin
      register_offset_reg <= head_rec[RecOffsetLsb+:OffsetWidth];
      register_data_reg <= head_addr;
      register_be_reg <= {head_rec[RecLastBeLsb+:`IPN_BE_W], head_rec[RecFirstBeLsb+:`IPN_BE_W]};
    end
  end

  assign register_valid = register_valid_reg;
  assign register_offset = register_offset_reg;
  assign register_data = register_data_reg;
  assign register_be = register_be_reg;

  // The pending flag stays up until the write has been in the registers for a cycle, so a
  // BAR0 read it releases sees the new value
  assign register_walk = walk_busy || register_valid_reg || register_done_reg;
  assign register_pending = (register_count_reg != 0) || register_record || register_walk;

  assign send_empty = (sendable_count_reg == {{EntryWidth{1'b0}}, sendable_retired_reg}) &&
      (register_count_reg == {{EntryWidth{1'b0}}, register_retired_reg}) && !walk_busy;

  // Nothing of the port is ahead of a record now decided: no write, ring or register write
  // queued or in the translator's output register
  assign records_clear = send_empty && !register_pending && !(rec_wr_valid && rec_sendable);

  // Discarded writes and rings
  // Those already written are the sendable count, less a head write that has started. A
  // record that arrives while the queue drops, or behind the retire pointer, belongs to an
  // entry flushed before its decision and counts if it is a write or a ring, so skip and
  // register records never count. A late record is charged to the last flush, because a port
  // in reset writes no records.
  reg                 flush_cause_egress_reg;
  wire                late_record;
  wire [EntryWidth:0] discarded_count;

  assign late_record = rec_wr_valid && (dropping || rec_offset[`IPN_SEQ_W-1]) && rec_sendable;
  assign discarded_count = (dropping ?
      sendable_count - {{EntryWidth{1'b0}}, head_started} : {(EntryWidth + 1) {1'b0}}) +
      {{EntryWidth{1'b0}}, late_record};

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_cause_egress_reg <= 1'b0;
    end else if (dropping) begin
      flush_cause_egress_reg <= ingress_rst_n;
    end
  end

  assign dropped_any = dropped_count != 0;
  assign retire_release = {{(`IPN_REL_DATA_W - `IPN_TLP_DATA_CRED_W) {1'b0}}, retire_credits};
  assign dropped_headers = {{(`IPN_REL_HDR_W - EntryWidth - 1) {1'b0}}, dropped_count};
  assign share_data_with_record = share_data + retire_release;
  assign retire_headers_next = overflow_due ? share_headers_with_record : OneReleaseHeader;
  assign retire_data_next = overflow_due ? share_data_with_record : retire_release;
  assign quiet_headers_next = overflow_due ? share_headers : {`IPN_REL_HDR_W{1'b0}};
  assign quiet_data_next = overflow_due ? share_data : {`IPN_REL_DATA_W{1'b0}};

  // The sum cannot pass 1024 while the partner keeps to its credits. Saturate anyway so a
  // misbehaving partner cannot wrap the lump release into a small number.
  assign dropped_credits_clipped = (dropped_credits[CreditSumWidth-1:`IPN_REL_DATA_W] != 0) ?
      {`IPN_REL_DATA_W{1'b1}} : dropped_credits[`IPN_REL_DATA_W-1:0];

  // Both outcomes of a cycle are registered, and the retirement picks one of them after the
  // registers. TX ready decides the retirement late through the builder and the arbiter, and
  // synthesis folded a select in front of the registers into the share's adder. The pick is
  // left to the receive credits, which form their sums for both values first.
  always @(posedge clk) begin
    if (!rst_n) begin
      retired_ph_reg <= 0;
      retired_pd_reg <= 0;
    end else begin
      retired_ph_reg <= retire_headers_next;
      retired_pd_reg <= retire_data_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg        <= 1'b0;
      release_retired_reg      <= 1'b0;
      quiet_ph_reg             <= 0;
      quiet_pd_reg             <= 0;
      discard_valid_reg        <= 1'b0;
      discard_count_reg        <= 0;
      discard_cause_egress_reg <= 1'b0;
      doorbell_valid_reg       <= 1'b0;
      doorbell_bits_reg        <= 0;
    end else if (dropping) begin
      // An ingress port in reset restarts its credits from the initial values, so the
      // lump goes back only when the records came from a port that stays up.
      release_valid_reg        <= dropped_any && ingress_rst_n;
      release_retired_reg      <= 1'b0;
      quiet_ph_reg             <= ingress_rst_n ? dropped_headers : 0;
      quiet_pd_reg             <= ingress_rst_n ? dropped_credits_clipped : 0;
      discard_valid_reg        <= discarded_count != 0;
      discard_count_reg        <= discarded_count;
      discard_cause_egress_reg <= ingress_rst_n;
      doorbell_valid_reg       <= 1'b0;
    end else begin
      release_valid_reg        <= retire_fire || overflow_due;
      release_retired_reg      <= retire_fire;
      quiet_ph_reg             <= quiet_headers_next;
      quiet_pd_reg             <= quiet_data_next;
      discard_valid_reg        <= late_record;
      discard_count_reg        <= discarded_count;
      discard_cause_egress_reg <= flush_cause_egress_reg;
      doorbell_valid_reg       <= retire_fire && (head_kind == `IPN_PREC_DOORBELL);
      if (retire_fire && (head_kind == `IPN_PREC_DOORBELL)) begin
        doorbell_bits_reg <= head_addr[`IPN_DOORBELLS-1:0];
      end
    end
  end

  assign release_valid        = release_valid_reg;
  assign release_retired      = release_retired_reg;
  assign retired_ph           = retired_ph_reg;
  assign retired_pd           = retired_pd_reg;
  assign quiet_ph             = quiet_ph_reg;
  assign quiet_pd             = quiet_pd_reg;
  assign discard_valid        = discard_valid_reg;
  assign discard_count        = discard_count_reg;
  assign discard_cause_egress = discard_cause_egress_reg;
  assign doorbell_valid       = doorbell_valid_reg;
  assign doorbell_bits        = doorbell_bits_reg;

endmodule
