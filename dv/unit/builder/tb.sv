// Egress unit testbench: posted queue, arbiter and builder of one port with all five sources

`include "ipn_defs.vh"

module tb;

  import "DPI-C" function void bm_write_define(
    input int id,
    input int addr_hi,
    input int addr_lo,
    input int length,
    input int first_be,
    input int last_be,
    input int tc,
    input int attr
  );
  import "DPI-C" function void bm_write_payload(
    input int id,
    input int index,
    input int value
  );
  import "DPI-C" function int bm_posted_piece(
    input int id,
    input int offset,
    input int mps,
    input int bus,
    input int device
  );
  import "DPI-C" function int bm_cpl(
    input int status,
    input int byte_count,
    input int lower_addr,
    input int requester,
    input int tag,
    input int tc,
    input int attr,
    input int length,
    input int data_lo,
    input int data_hi,
    input int locked,
    input int bus,
    input int device
  );
  import "DPI-C" function void bm_cbuf_write(
    input int row,
    input int lane,
    input int value
  );
  import "DPI-C" function int bm_mrd(
    input int addr_hi,
    input int addr_lo,
    input int length,
    input int first_be,
    input int last_be,
    input int tag,
    input int tc,
    input int attr,
    input int bus,
    input int device
  );
  import "DPI-C" function int bm_rcpl(
    input int status,
    input int byte_count,
    input int lower_addr,
    input int requester,
    input int tag,
    input int tc,
    input int attr,
    input int length,
    input int row,
    input int lane,
    input int bus,
    input int device
  );
  import "DPI-C" function int bm_msix(
    input int addr_hi,
    input int addr_lo,
    input int data,
    input int bus,
    input int device
  );
  import "DPI-C" function int bm_tlp_size();
  import "DPI-C" function int bm_tlp_dw(input int index);
  import "DPI-C" function int bm_data_credits(input int dws);
  import "DPI-C" function int bm_credit_ok(
    input int limit,
    input int consumed,
    input int need,
    input int width
  );

  // Run size
  localparam int WRITES = 3000;
  localparam int CPLS = 700;
  localparam int MIN_TLPS = 2000;
  localparam int MAX_CYCLES = 300000;
  localparam int READS = 900;
  localparam int RETURNS = 900;
  localparam int MSIXS = 400;
  localparam int BURST = 48;
  localparam int CBUF_DWS = `IPN_CBUF_ROWS * 16;

  // Kinds of TLP on the TX stream
  localparam int KindPosted = 0;
  localparam int KindMsix = 1;
  localparam int KindRead = 2;
  localparam int KindCpl = 3;

  logic [`IPN_DATA_W-1:0] cbuf_rd_data;

  `include "egress.svh"

  // Release that holds
  wire [ `IPN_REL_HDR_W-1:0] release_ph;
  wire [`IPN_REL_DATA_W-1:0] release_pd;

  assign release_ph = release_retired ? retired_ph : quiet_ph;
  assign release_pd = release_retired ? retired_pd : quiet_pd;

  // Completion buffer, read one cycle after the request
  logic [`IPN_DATA_W-1:0] cbuf_mem[`IPN_CBUF_ROWS];

  always @(posedge clk) begin
    if (cbuf_rd_en) cbuf_rd_data <= cbuf_mem[cbuf_rd_row];
  end

  // Scoreboard state
  typedef struct {
    int id;
    int seq;
    int length;
    int offset;
    bit discarded;
  } write_t;

  typedef struct {
    int status;
    int byte_count;
    int lower_addr;
    int requester;
    int tag;
    int tc;
    int attr;
    int length;
    int data_lo;
    int data_hi;
    int locked;
    bit stamp_en;
    int stamp;
  } cpl_t;

  typedef struct {
    int seq;
    int kind;
    logic [63:0] addr;
    int offset;
    int length;
    int first_be;
    int last_be;
    int tc;
    int attr;
    int ticket;
    int delay;
    bit dropped;
    bit fresh;
  } record_t;

  // Queue entry from allocation until its credits come back. Sendable entries hold a written
  // write or doorbell marker, which a reset discard counts, and never a register write.
  typedef struct {
    int seq;
    int credits;
    int cycle;
    bit sendable;
  } entry_t;

  typedef struct {
    int row;
    logic [`IPN_DATA_W-1:0] data;
  } row_write_t;

  typedef struct {
    logic [63:0] addr;
    int length;
    int first_be;
    int last_be;
    int tag;
    int tc;
    int attr;
    int taken_at;
  } read_t;

  // A returned completion from its draw until it is both reported sent and seen on the wire
  typedef struct {
    int status;
    int byte_count;
    int lower_addr;
    int requester;
    int tag;
    int tc;
    int attr;
    int length;
    int start;
    int span;
    bit poison;
    bit sent;
    bit checked;
  } return_t;

  typedef struct {
    logic [63:0] addr;
    int data;
  } msix_t;

  // A register write from its record until it leaves on register_*. A write whose entry an
  // egress reset flushed has a last cycle (due), which it must meet exactly when exact is set.
  // A fresh write had its start beat after the first cycle of the last egress reset, and one
  // that joins a walk holds the forwarded writes at the head until it has left.
  typedef logic [`IPN_BAR0_OFFSET_W-3+64+8:0] register_fields_t;

  typedef struct {
    register_fields_t fields;
    int seq;
    int arrival;
    int due;
    bit scratch;
    bit flushed;
    bit walked;
    bit exact;
    bit fresh;
    bit holds;
  } register_t;

  typedef struct {
    int seq;
    int out;
  } register_out_t;

  // A forwarded write that must reach the head by the cycle due
  typedef struct {
    int seq;
    int due;
    bit in_walk;
  } head_wait_t;

  localparam int HEAD_CYCLES = 3;

  write_t expected_writes[$];
  read_t expected_reads[$];
  return_t accepted_returns[$];
  msix_t expected_msixs[$];
  cpl_t expected_cpls[$];
  int expected_doorbells[$];
  register_t expected_registers[$];
  register_fields_t dropped_scratch[$];
  register_out_t registers_out[$];
  head_wait_t head_waits[$];
  int retire_order[$];
  record_t pending_records[$];
  row_write_t pending_rows[$];
  entry_t outstanding[$];

  int cycle = 0;
  int errors = 0;
  int tlps_checked = 0;
  int posted_tlps = 0;
  int cpl_tlps = 0;
  int writes_made = 0;
  int cpls_made = 0;
  int reads_made = 0;
  int returns_made = 0;
  int msixs_made = 0;
  int read_tlps = 0;
  int return_tlps = 0;
  int msix_tlps = 0;
  int poisoned_returns = 0;
  // Completions checked, by the requester's tag bits T9 and T8
  int cpl_tag_classes[4];
  int return_tag_classes[4];
  int returns_sent = 0;
  int cbuf_reads = 0;
  int cbuf_next = 0;
  int cbuf_used = 0;
  int nph_used = 0;
  int rx_kind = 0;
  int burst_phase = 0;
  int burst_left = 0;
  int burst_seen = 0;
  int burst_idle[3] = '{0, 0, 0};
  int burst_cycles[3] = '{0, 0, 0};
  bit burst_running = 1'b0;
  int ready_cycles = 0;
  int read_wait_max = 0;
  int next_id = 0;
  int rows_written = 0;
  int alloc_total = 0;
  longint alloc_credit_total = 0;
  longint release_ph_total = 0;
  longint release_pd_total = 0;
  longint unreleased_ph_total = 0;
  longint unreleased_pd_total = 0;
  longint lump_ph_total = 0;
  longint discard_total = 0;
  longint discard_expected_total = 0;
  int flush_hits = 0;
  int flush_count = 0;
  int bme_discards = 0;
  int poisoned_tlps = 0;
  int mixed_mps_writes = 0;
  int doorbells_seen = 0;
  int registers_seen = 0;
  int registers_at_once = 0;
  int registers_walked = 0;
  int registers_joined = 0;
  int scratch_discards = 0;
  int scratch_kept_walked = 0;
  int scratch_kept_at_once = 0;
  int fresh_joins = 0;
  int forward_holds = 0;
  int register_heads_held = 0;
  bit register_head_now = 1'b0;
  bit register_head_last = 1'b0;
  int head_checks = 0;
  int bypass_checks = 0;
  int walks = 0;
  int resume_checks = 0;
  bit register_valid_last = 1'b0;

  // Walk of the last egress reset. It runs to the last flushed entry, so every flushed record
  // of a reset that started one joins it, and walk_end is the latest cycle it can still run.
  bit egress_low_last = 1'b0;
  bit egress_first = 1'b0;
  bit egress_second = 1'b0;
  bit fresh_joined = 1'b0;

  // What comes in around the last egress reset
  localparam int ResetWalkForward = 0;
  localparam int ResetWalkRegisters = 2;
  int reset_kind = ResetWalkRegisters;
  bit forward_walk = 1'b0;
  int walk_forwards = 0;
  int walk_first = -1000;
  int walk_seq0 = 0;
  bit walk_on = 1'b0;
  int walk_owed = 0;
  int walk_end = -1000;
  int late_register_last = -1000;

  // Traffic that waited behind the walk must reach the head soon after the walk's end
  bit resume_armed = 1'b0;
  bit resume_seen = 1'b0;
  bit stimulus_on = 1'b1;

  // Config history, one entry per cycle
  byte mps_history[];
  bit bme_history[];
  int posted_sop_cycles[3];

  // Credits consumed as seen on the wire
  int ph_used = 0;
  int pd_used = 0;
  int cplh_used = 0;
  int cpld_used = 0;
  int credit_mode[5];
  bit source_on[5] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1};
  int flush_left = 0;
  int egress_reset_left = 0;
  int egress_timer = 1500;
  int egress_resets = 0;
  int egress_hits = 0;
  int egress_drop_allocs = 0;
  int dropped_records = 0;
  int late_records = 0;
  int lumps = 0;
  bit late_record = 1'b0;
  bit late_record_last = 1'b0;
  bit flush_cause_egress = 1'b0;
  bit egress_tail = 1'b0;
  bit dropping_last = 1'b0;
  bit ingress_alive_last = 1'b1;
  int bme_low_left = 0;

  // The write whose posted start beat was last on offer, and whether that was its last piece.
  // A reset leaves it out of the discard count, an egress reset from its first piece on and a
  // flush from its last one.
  bit offered_valid = 1'b0;
  bit offered_last = 1'b0;
  int offered_seq = 0;
  int started_discards = 0;

  // TLP being received
  int rx_dws[$];
  bit rx_poison[$];
  bit rx_active = 1'b0;
  bit rx_flushed = 1'b0;
  int rx_sop_cycle = 0;
  bit sop_waiting = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic int effective_mps(input int value);
    return (value == 0) ? 0 : 1;
  endfunction

  // Writes go on past WRITES, up to twice as many, until every case around the walks has
  // been met twice
  function automatic bit writes_wanted();
    bit lacking = scratch_kept_walked < 2 || scratch_kept_at_once < 2 || fresh_joins < 2 ||
        forward_holds < 2 || register_heads_held < 2 || bypass_checks < 2;
    return writes_made < (lacking ? 2 * WRITES : WRITES);
  endfunction

  // Posted writes and markers from the ingress side
  task automatic make_record();
    record_t record;
    int rows;
    int credits;
    int page_offset;
    int kind_draw;
    int index;
    bit in_reset;
    bit walk_window;
    bit scratch;
    logic [`IPN_DATA_W-1:0] row_data;

    // Entries allocated while the egress port is in reset are flushed. In a reset that starts
    // no walk most of them are register writes, and those of its first two cycles go to the
    // scratchpads, so they are dropped. A walk of the first kind sees only forwarded writes
    // flushed, so none is held, and after two more forwarded writes a third of the records
    // that come while it runs are register writes or rings, which wait for it at the head.
    // In a walk of the second kind every flushed entry is a register write, half of them to
    // the scratchpads, and the fresh ones join the walk and hold the forwarded writes behind
    // them. A third of the other register writes go to the scratchpads.
    in_reset = !egress_rst_n || egress_tail;
    walk_window = walk_on && cycle <= walk_end;
    kind_draw = $urandom_range(99);
    scratch = $urandom_range(2) == 0;
    if (reset_kind == ResetWalkForward && (in_reset || walk_window)) begin
      kind_draw = (!in_reset && walk_forwards >= 2 && $urandom_range(2) == 0) ?
          ($urandom_range(1) == 0 ? 99 : 94) : $urandom_range(83);
      if (!in_reset && kind_draw < 84) walk_forwards++;
    end else if (reset_kind == ResetWalkRegisters && in_reset) begin
      kind_draw = 99;
      scratch = $urandom_range(1) == 0;
    end else if (in_reset && !walk_on) begin
      if ($urandom_range(3) != 0) kind_draw = 99;
      scratch = egress_first || egress_second || $urandom_range(1) == 0;
    end
    record.kind = (kind_draw < 84) ? `IPN_PREC_FORWARD : (kind_draw < 90) ? `IPN_PREC_SKIP :
        (kind_draw < 95) ? `IPN_PREC_DOORBELL : `IPN_PREC_REGISTER;
    if (record.kind == `IPN_PREC_FORWARD) begin
      case ($urandom_range(3))
        0: record.length = 64;
        1: record.length = $urandom_range(1, 4);
        default: record.length = $urandom_range(1, 64);
      endcase
    end else begin
      record.length = $urandom_range(1, 2);
    end
    page_offset = $urandom_range(1024 - record.length);
    if ($urandom_range(3) == 0 && record.length == 64) begin
      page_offset = 0;
    end
    record.addr[63:32] = ($urandom_range(9) < 3) ? $urandom() : 32'd0;
    record.addr[31:12] = $urandom();
    record.addr[11:0] = 12'(page_offset * 4);
    if (record.length == 1) begin
      record.first_be = $urandom_range(15);
      record.last_be = 0;
    end else begin
      record.first_be = $urandom_range(1, 15);
      record.last_be = $urandom_range(1, 15);
    end
    record.tc = $urandom_range(7);
    record.attr = $urandom_range(7);
    if (record.kind == `IPN_PREC_DOORBELL) begin
      record.addr[31:0] = $urandom();
    end
    // A register record carries the write's data in place of the address
    record.offset = scratch ? $urandom_range('h40, 'h4F) : $urandom_range(4095);
    if (record.kind == `IPN_PREC_REGISTER) begin
      record.addr = {$urandom(), $urandom()};
    end
    rows = (record.length + 15) / 16;
    credits = bm_data_credits(record.length);

    alloc_valid = 1'b1;
    alloc_rows = rows[`IPN_MAX_ROWS_W-1:0];
    alloc_data_credits = credits[`IPN_TLP_DATA_CRED_W-1:0];
    #1;
    if (!alloc_ok) begin
      return;
    end

    record.seq = alloc_seq;
    record.dropped = 1'b0;
    record.fresh = !egress_first && !egress_second;
    alloc_total++;
    alloc_credit_total += credits;
    outstanding.push_back('{seq: alloc_seq, credits: credits, cycle: cycle, sendable: 1'b0});
    bm_write_define(next_id, record.addr[63:32], record.addr[31:0], record.length,
                    record.first_be, record.last_be, record.tc, record.attr);
    for (int row = 0; row < rows; row++) begin
      for (int lane = 0; lane < 16; lane++) begin
        index = row * 16 + lane;
        row_data[32*lane+:32] = $urandom();
        if (index < record.length) begin
          bm_write_payload(next_id, index, row_data[32*lane+:32]);
        end
      end
      pending_rows.push_back('{row: (alloc_row + row) % 256, data: row_data});
    end
    record.ticket = rows_written + pending_rows.size();
    record.delay = $urandom_range(4);
    pending_records.push_back(record);
    writes_made++;
    if (burst_phase == 6 && burst_left > 0) burst_left--;
    next_id++;
  endtask

  function automatic cpl_t draw_cpl();
    cpl_t cpl;
    int draw = $urandom_range(9);
    cpl.status = (draw < 6) ? `IPN_CPL_SC : (draw < 8) ? `IPN_CPL_UR : `IPN_CPL_CA;
    cpl.length = (cpl.status == `IPN_CPL_SC) ? $urandom_range(1, 2) : 0;
    cpl.locked = (cpl.length == 0) ? ($urandom_range(4) == 0) : 0;
    cpl.byte_count = $urandom_range(4095);
    cpl.lower_addr = $urandom_range(127);
    cpl.requester = $urandom_range(65535);
    cpl.tag = $urandom_range(1023);
    cpl.tc = $urandom_range(7);
    cpl.attr = $urandom_range(7);
    cpl.data_lo = $urandom();
    cpl.data_hi = $urandom();
    cpl.stamp_en = $urandom_range(1);
    cpl.stamp = ($urandom_range(3) == 0) ? (arrival_count - $urandom_range(3)) % 256 :
        arrival_count;
    return cpl;
  endfunction

  task automatic drive_cpl(input cpl_t cpl);
    cpl_valid = 1'b1;
    cpl_status = cpl.status[2:0];
    cpl_byte_count = cpl.byte_count[11:0];
    cpl_lower_addr = cpl.lower_addr[6:0];
    cpl_requester_id = cpl.requester[15:0];
    cpl_tag = cpl.tag[9:0];
    cpl_tc = cpl.tc[2:0];
    cpl_attr = cpl.attr[2:0];
    cpl_length = cpl.length[1:0];
    cpl_data = {cpl.data_hi[31:0], cpl.data_lo[31:0]};
    cpl_locked = cpl.locked[0];
    cpl_stamp_en = cpl.stamp_en;
    cpl_stamp = cpl.stamp[7:0];
  endtask

  // Read pieces: 4-DW headers for about a third of them, Length 0 meaning 1024 DWs
  function automatic read_t draw_read();
    read_t read;
    read.addr[63:32] = ($urandom_range(2) == 0) ? $urandom_range(1, 32'hFFFF_FFFF) : 32'd0;
    read.addr[31:0] = ($urandom() & 32'hFFFF_FFFC);
    read.length = ($urandom_range(3) == 0) ? 1 : $urandom_range(0, 1023);
    if (read.length == 1) begin
      read.first_be = $urandom_range(15);
      read.last_be  = 0;
    end else begin
      read.first_be = $urandom_range(1, 15);
      read.last_be  = $urandom_range(1, 15);
    end
    read.tag  = $urandom_range(255);
    read.tc   = $urandom_range(7);
    read.attr = $urandom_range(7);
    return read;
  endfunction

  task automatic drive_read(input read_t read);
    piece_valid = 1'b1;
    piece_addr = read.addr;
    piece_length = read.length[9:0];
    piece_first_be = read.first_be[3:0];
    piece_last_be = read.last_be[3:0];
    piece_tag = read.tag[7:0];
    piece_tc = read.tc[2:0];
    piece_attr = read.attr[2:0];
  endtask

  // Returned completions. Their data is written into the buffer model and the C model
  // when drawn, in a ring that wraps at the end of the buffer. A burst takes completions
  // whose header and data fit one beat and one row. Returns 0 when the ring is full.
  function automatic bit draw_return(output return_t cpl, input bit one_row);
    int draw = $urandom_range(99);
    int skip;
    int row;
    int lane;
    int value;

    cpl.length = one_row ? ((draw < 30) ? 0 : $urandom_range(1, 13)) :
        (draw < 20) ? 0 : (draw < 60) ? $urandom_range(1, 13) :
        (draw < 85) ? $urandom_range(14, 63) : 64;
    cpl.status = (cpl.length != 0) ? `IPN_CPL_SC :
        ($urandom_range(1) == 0) ? `IPN_CPL_UR : `IPN_CPL_CA;
    cpl.byte_count = $urandom_range(4095);
    cpl.lower_addr = $urandom_range(127);
    cpl.requester = $urandom_range(65535);
    cpl.tag = $urandom_range(1023);
    cpl.tc = $urandom_range(7);
    cpl.attr = $urandom_range(7);
    cpl.poison = (cpl.length != 0) && ($urandom_range(7) == 0);
    cpl.sent = 1'b0;
    cpl.checked = 1'b0;
    if (cpl.length == 0) begin
      cpl.start = $urandom_range(CBUF_DWS - 1);
      cpl.span  = 0;
      return 1'b1;
    end
    skip = ($urandom_range(2) == 0) ? $urandom_range(1, 40) : 0;
    if (one_row) begin
      lane = (cbuf_next + skip) % 16;
      if (lane + cpl.length > 16) skip += 16 - lane;
    end
    if (cbuf_used + skip + cpl.length > CBUF_DWS) return 1'b0;
    cpl.start = (cbuf_next + skip) % CBUF_DWS;
    cpl.span = skip + cpl.length;
    cbuf_next = (cpl.start + cpl.length) % CBUF_DWS;
    cbuf_used += cpl.span;
    for (int index = 0; index < cpl.length; index++) begin
      row = ((cpl.start + index) % CBUF_DWS) / 16;
      lane = (cpl.start + index) % 16;
      value = $urandom();
      cbuf_mem[row][32*lane+:32] = value;
      bm_cbuf_write(row, lane, value);
    end
    return 1'b1;
  endfunction

  task automatic drive_return(input return_t cpl);
    int credits = bm_data_credits(cpl.length);
    rcpl_valid = 1'b1;
    rcpl_status = cpl.status[2:0];
    rcpl_byte_count = cpl.byte_count[11:0];
    rcpl_lower_addr = cpl.lower_addr[6:0];
    rcpl_requester_id = cpl.requester[15:0];
    rcpl_tag = cpl.tag[9:0];
    rcpl_tc = cpl.tc[2:0];
    rcpl_attr = cpl.attr[2:0];
    rcpl_length = cpl.length[6:0];
    rcpl_row = 9'(cpl.start / 16);
    rcpl_dw = 4'(cpl.start % 16);
    rcpl_poison = cpl.poison;
    rcpl_data_credits = credits[4:0];
  endtask

  // The buffer space of a completion is freed once it was reported sent and checked
  task automatic free_returns();
    while (accepted_returns.size() != 0 && accepted_returns[0].sent &&
           accepted_returns[0].checked) begin
      cbuf_used -= accepted_returns[0].span;
      void'(accepted_returns.pop_front());
    end
  endtask

  // A report overwrites the completion's data in the buffer model (the C model keeps it),
  // so a row read after the report shows up as a data mismatch
  task automatic take_sent();
    int index;
    int row;
    int lane;
    returns_sent++;
    for (index = 0; index < accepted_returns.size(); index++) begin
      if (!accepted_returns[index].sent) break;
    end
    if (index == accepted_returns.size()) begin
      fail("rcpl_sent without an accepted completion");
      return;
    end
    accepted_returns[index].sent = 1'b1;
    for (int dw = 0; dw < accepted_returns[index].length; dw++) begin
      row  = ((accepted_returns[index].start + dw) % CBUF_DWS) / 16;
      lane = (accepted_returns[index].start + dw) % 16;
      cbuf_mem[row][32*lane+:32] = $urandom();
    end
    free_returns();
  endtask

  // Every row read must hold data of an accepted completion not yet reported sent
  task automatic check_cbuf_read();
    bit found = 1'b0;
    int first;
    int last;
    cbuf_reads++;
    foreach (accepted_returns[index]) begin
      if (accepted_returns[index].sent || accepted_returns[index].length == 0) continue;
      first = accepted_returns[index].start / 16;
      last = (accepted_returns[index].start + accepted_returns[index].length - 1) / 16;
      for (int row = first; row <= last; row++) begin
        if ((row % `IPN_CBUF_ROWS) == cbuf_rd_row) found = 1'b1;
      end
    end
    if (!found) fail($sformatf("buffer row %0d read outside every waiting completion", cbuf_rd_row));
  endtask

  function automatic msix_t draw_msix();
    msix_t msix;
    msix.addr[63:32] = ($urandom_range(2) == 0) ? $urandom_range(1, 32'hFFFF_FFFF) : 32'd0;
    msix.addr[31:0] = ($urandom() & 32'hFFFF_FFFC);
    msix.data = $urandom();
    return msix;
  endfunction

  // The id of each forwarded write follows its queue entry
  int id_of_seq[256];

  // Partner credit release, per class: 0 generous, 1 throttled, 2 withheld, 3 drip (a
  // header credit only once every one is used, data credits one by one up to 20), so that
  // sources sharing a class meet at the last credit
  task automatic release_credits();
    int room;
    if (burst_phase >= 4) return;
    if (cycle % 2500 == 0) begin
      for (int index = 0; index < 5; index++) begin
        credit_mode[index] = stimulus_on ? $urandom_range(3) : 0;
      end
    end
    if (!stimulus_on) begin
      for (int index = 0; index < 5; index++) begin
        credit_mode[index] = 0;
      end
    end
    // Non-posted headers trickle in slower than pieces come, so pieces wait on single credits
    room = 32 - int'(12'(nph_limit - 12'(nph_used)));
    if (room > 0 && (credit_mode[4] == 0 || (credit_mode[4] == 1 && $urandom_range(29) == 0)))
      nph_limit = nph_limit + 12'(credit_mode[4] == 0 ? $urandom_range(1, room) : 1);
    room = 64 - int'(12'(ph_limit - 12'(ph_used)));
    if (room > 0 && (credit_mode[0] == 0 || (credit_mode[0] == 1 && $urandom_range(9) == 0)))
      ph_limit = ph_limit + 12'(credit_mode[0] == 0 ? $urandom_range(1, room) : 1);
    room = 1024 - int'(16'(pd_limit - 16'(pd_used)));
    if (room > 0 && (credit_mode[1] == 0 || (credit_mode[1] == 1 && $urandom_range(9) == 0)))
      pd_limit = pd_limit + 16'(credit_mode[1] == 0 ? $urandom_range(1, room) :
          $urandom_range(1, (room < 8) ? room : 8));
    room = 32 - int'(12'(cplh_limit - 12'(cplh_used)));
    if (room > 0 && (credit_mode[2] == 0 || (credit_mode[2] == 1 && $urandom_range(9) == 0)))
      cplh_limit = cplh_limit + 12'(credit_mode[2] == 0 ? $urandom_range(1, room) : 1);
    room = 32 - int'(16'(cpld_limit - 16'(cpld_used)));
    if (room > 0 && (credit_mode[3] == 0 || (credit_mode[3] == 1 && $urandom_range(9) == 0)))
      cpld_limit = cpld_limit + 16'(credit_mode[3] == 0 ? $urandom_range(1, room) : 1);
    if (credit_mode[0] == 3 && ph_limit == 12'(ph_used) && $urandom_range(3) == 0)
      ph_limit = ph_limit + 12'd1;
    if (credit_mode[1] == 3 && int'(16'(pd_limit - 16'(pd_used))) < 20 && $urandom_range(7) == 0)
      pd_limit = pd_limit + 16'd1;
    if (credit_mode[2] == 3 && cplh_limit == 12'(cplh_used) && $urandom_range(3) == 0)
      cplh_limit = cplh_limit + 12'd1;
    if (credit_mode[3] == 3 && int'(16'(cpld_limit - 16'(cpld_used))) < 20 &&
        $urandom_range(7) == 0)
      cpld_limit = cpld_limit + 16'd1;
    if (credit_mode[4] == 3 && nph_limit == 12'(nph_used) && $urandom_range(3) == 0)
      nph_limit = nph_limit + 12'd1;
  endtask

  // Checks of one received TLP
  task automatic check_credit(input string name, input int limit, input int used, input int need,
                              input int width, input bit is_infinite);
    if (!is_infinite && !bm_credit_ok(limit, used, need, width)) begin
      fail($sformatf("%s credit exceeded: limit %0d used %0d need %0d", name, limit, used, need));
    end
  endtask

  function automatic bit window_has_mps(input int start, input int value);
    for (int index = (start < 0) ? 0 : start; index <= cycle; index++) begin
      if (effective_mps(mps_history[index]) == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit window_has_bme(input int start, input bit value);
    for (int index = (start < 0) ? 0 : start; index <= cycle; index++) begin
      if (bme_history[index] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit match_model(input int header_skip_poisoned);
    int size = bm_tlp_size();
    if (size != rx_dws.size()) return 1'b0;
    for (int index = 0; index < size; index++) begin
      if (header_skip_poisoned != 0 && rx_poison[index / 16]) continue;
      if (rx_dws[index] != bm_tlp_dw(index)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_posted();
    int window_start = posted_sop_cycles[0] - 1;
    bit matched = 1'b0;
    int dws;
    int used_mps = -1;

    posted_tlps++;
    if (rx_flushed) begin
      // Cut short by a flush: the framing, the poison and the credits are checked
      dws = rx_dws[0][9:0];
      check_credit("PH", ph_limit, ph_used, 1, 12, infinite[`IPN_CRED_PH]);
      check_credit("PD", pd_limit, pd_used, bm_data_credits(dws), 16, infinite[`IPN_CRED_PD]);
      ph_used = (ph_used + 1) % 4096;
      pd_used = (pd_used + bm_data_credits(dws)) % 65536;
      poisoned_tlps++;
      return;
    end
    while (expected_writes.size() != 0 && !matched) begin
      for (int mps = 0; mps < 2 && !matched; mps++) begin
        if (!window_has_mps(window_start, mps)) continue;
        dws = bm_posted_piece(expected_writes[0].id, expected_writes[0].offset, mps, cfg_bus,
                              cfg_device);
        if (match_model(0)) begin
          matched = 1'b1;
          used_mps = mps;
        end
      end
      if (!matched && expected_writes[0].discarded) begin
        void'(expected_writes.pop_front());
      end else begin
        break;
      end
    end
    if (!matched) begin
      fail($sformatf("posted TLP matches no expected piece (DW0 %08x, %0d DWs)", rx_dws[0],
                     rx_dws.size()));
      return;
    end
    if (!window_has_bme(window_start, 1'b1)) begin
      fail("posted piece sent while Bus Master Enable was clear");
    end
    check_credit("PH", ph_limit, ph_used, 1, 12, infinite[`IPN_CRED_PH]);
    check_credit("PD", pd_limit, pd_used, bm_data_credits(dws), 16, infinite[`IPN_CRED_PD]);
    ph_used = (ph_used + 1) % 4096;
    pd_used = (pd_used + bm_data_credits(dws)) % 65536;
    if (expected_writes[0].offset != 0 && used_mps >= 0) begin
      mixed_mps_writes += (window_has_mps(window_start, 1 - used_mps)) ? 1 : 0;
    end
    expected_writes[0].offset += dws;
    if (expected_writes[0].offset == expected_writes[0].length) begin
      void'(expected_writes.pop_front());
    end
    tlps_checked++;
  endtask

  task automatic check_cpl();
    cpl_t cpl;
    int stamp_distance;
    int queued_distance;

    cpl_tlps++;
    if (expected_cpls.size() == 0) begin
      fail("completion without a request");
      return;
    end
    cpl = expected_cpls.pop_front();
    cpl_tag_classes[cpl.tag >> 8]++;
    void'(bm_cpl(cpl.status, cpl.byte_count, cpl.lower_addr, cpl.requester, cpl.tag, cpl.tc,
                 cpl.attr, cpl.length, cpl.data_lo, cpl.data_hi, cpl.locked, cfg_bus,
                 cfg_device));
    if (!match_model(0)) begin
      fail($sformatf("completion differs from the model (DW0 %08x)", rx_dws[0]));
    end
    foreach (rx_poison[index]) begin
      if (rx_poison[index]) fail("completion sent poisoned");
    end
    if (cpl.stamp_en) begin
      stamp_distance = (cpl.stamp - retire_count) & 255;
      queued_distance = (arrival_count - retire_count) & 255;
      if (stamp_distance != 0 && stamp_distance <= queued_distance) begin
        fail("completion passed a posted write ahead of its stamp");
      end
    end
    check_credit("CplH", cplh_limit, cplh_used, 1, 12, infinite[`IPN_CRED_CPLH]);
    check_credit("CplD", cpld_limit, cpld_used, bm_data_credits(cpl.length), 16,
                 infinite[`IPN_CRED_CPLD]);
    cplh_used = (cplh_used + 1) % 4096;
    cpld_used = (cpld_used + bm_data_credits(cpl.length)) % 65536;
    tlps_checked++;
  endtask

  // A TLP of one of the new sources, against the head of its expectation
  task automatic check_read();
    read_t read;
    read_tlps++;
    if (expected_reads.size() == 0) begin
      fail("MRd without a piece");
      return;
    end
    read = expected_reads.pop_front();
    if (ready_cycles - read.taken_at > read_wait_max) read_wait_max = ready_cycles - read.taken_at;
    void'(bm_mrd(read.addr[63:32], read.addr[31:0], read.length, read.first_be, read.last_be,
                 read.tag, read.tc, read.attr, cfg_bus, cfg_device));
    if (!match_model(0)) fail($sformatf("MRd differs from the model (DW0 %08x)", rx_dws[0]));
    foreach (rx_poison[index]) if (rx_poison[index]) fail("MRd sent poisoned");
    check_credit("NPH", nph_limit, nph_used, 1, 12, infinite[`IPN_CRED_NPH]);
    check_credit("NPD", npd_limit, 0, 0, 16, infinite[`IPN_CRED_NPD]);
    nph_used = (nph_used + 1) % 4096;
    tlps_checked++;
  endtask

  function automatic bit model_msix(input msix_t msix);
    void'(bm_msix(msix.addr[63:32], msix.addr[31:0], msix.data, cfg_bus, cfg_device));
    return 1'b1;
  endfunction

  // An MWr start beat on the TX stream that is the next MSI-X write
  function automatic bit beat_is_msix();
    if (expected_msixs.size() == 0) return 1'b0;
    void'(model_msix(expected_msixs[0]));
    if (!tx_eop) return 1'b0;
    for (int index = 0; index < bm_tlp_size(); index++) begin
      if (tx_data[32*index+:32] != bm_tlp_dw(index)) return 1'b0;
    end
    return tx_byte_valid == 64'((65'd1 << (4 * bm_tlp_size())) - 1);
  endfunction

  task automatic check_msix();
    msix_tlps++;
    void'(expected_msixs.pop_front());
    foreach (rx_poison[index]) if (rx_poison[index]) fail("MSI-X write sent poisoned");
    check_credit("PH", ph_limit, ph_used, 1, 12, infinite[`IPN_CRED_PH]);
    check_credit("PD", pd_limit, pd_used, 1, 16, infinite[`IPN_CRED_PD]);
    ph_used = (ph_used + 1) % 4096;
    pd_used = (pd_used + 1) % 65536;
    tlps_checked++;
  endtask

  function automatic bit match_return(input int index);
    return_t cpl = accepted_returns[index];
    void'(bm_rcpl(cpl.status, cpl.byte_count, cpl.lower_addr, cpl.requester, cpl.tag, cpl.tc,
                  cpl.attr, cpl.length, cpl.start / 16, cpl.start % 16, cfg_bus, cfg_device));
    return match_model(0);
  endfunction

  // A completion is a local one when it matches the local head, else the returned head
  task automatic check_any_cpl();
    int index;
    cpl_t cpl;
    bit local_match = 1'b0;

    if (expected_cpls.size() != 0) begin
      cpl = expected_cpls[0];
      void'(bm_cpl(cpl.status, cpl.byte_count, cpl.lower_addr, cpl.requester, cpl.tag, cpl.tc,
                   cpl.attr, cpl.length, cpl.data_lo, cpl.data_hi, cpl.locked, cfg_bus,
                   cfg_device));
      local_match = match_model(0);
    end
    if (local_match) begin
      check_cpl();
      return;
    end
    for (index = 0; index < accepted_returns.size(); index++) begin
      if (!accepted_returns[index].checked) break;
    end
    if (index == accepted_returns.size()) begin
      fail($sformatf("completion matches neither source (DW0 %08x)", rx_dws[0]));
      return;
    end
    return_tlps++;
    return_tag_classes[accepted_returns[index].tag >> 8]++;
    if (!match_return(index)) begin
      fail($sformatf("returned completion differs from the model (DW0 %08x, %0d DWs)", rx_dws[0],
                     rx_dws.size()));
      for (int dw = 0; dw < rx_dws.size() && dw < bm_tlp_size(); dw++) begin
        if (rx_dws[dw] != bm_tlp_dw(dw)) begin
          $display("  DW %0d: sent %08x, model %08x (data starts at row %0d lane %0d)", dw,
                   rx_dws[dw], bm_tlp_dw(dw), accepted_returns[index].start / 16,
                   accepted_returns[index].start % 16);
        end
      end
    end
    foreach (rx_poison[beat]) begin
      if (rx_poison[beat] != accepted_returns[index].poison) begin
        fail($sformatf("returned completion beat %0d poison %0d, expected %0d", beat,
                       rx_poison[beat], accepted_returns[index].poison));
      end
    end
    if (accepted_returns[index].poison) poisoned_returns++;
    check_credit("CplH", cplh_limit, cplh_used, 1, 12, infinite[`IPN_CRED_CPLH]);
    check_credit("CplD", cpld_limit, cpld_used, bm_data_credits(accepted_returns[index].length),
                 16, infinite[`IPN_CRED_CPLD]);
    cplh_used = (cplh_used + 1) % 4096;
    cpld_used = (cpld_used + bm_data_credits(accepted_returns[index].length)) % 65536;
    accepted_returns[index].checked = 1'b1;
    free_returns();
    tlps_checked++;
  endtask

  // One accepted TX beat. The kind is told on the start beat, and only posted-queue writes
  // take part in the flush rules.
  task automatic take_beat();
    int lanes = 0;
    for (int lane = 0; lane < 16; lane++) begin
      if (tx_byte_valid[4*lane+:4] == 4'hF) lanes = lane + 1;
    end
    if (tx_sop) begin
      if (rx_active) fail("start beat inside a TLP");
      rx_dws.delete();
      rx_poison.delete();
      rx_active = 1'b1;
      rx_flushed = rx_flushed && sop_waiting;
      rx_kind = tx_kind();
    end else if (!rx_active) begin
      fail("beat outside a TLP");
      return;
    end
    if (rx_kind == KindPosted) begin
      if (tx_poison && !rx_flushed) fail("beat poisoned without a flush");
      if (!tx_poison && rx_flushed) fail("beat after a flush not poisoned");
    end
    for (int lane = 0; lane < lanes; lane++) begin
      rx_dws.push_back(tx_data[32*lane+:32]);
    end
    rx_poison.push_back(tx_poison);
    sop_waiting = 1'b0;
    if (tx_sop) begin
      rx_sop_cycle = cycle;
    end
    if (tx_eop) begin
      rx_active = 1'b0;
      if (burst_running) burst_seen++;
      case (rx_kind)
        KindPosted: begin
          check_posted();
          posted_sop_cycles[0] = posted_sop_cycles[1];
          posted_sop_cycles[1] = posted_sop_cycles[2];
          posted_sop_cycles[2] = rx_sop_cycle;
        end
        KindMsix: check_msix();
        KindRead: check_read();
        default: begin
          if (rx_flushed) fail("completion cut by a flush");
          check_any_cpl();
        end
      endcase
      rx_flushed = 1'b0;
    end
  endtask

  // A posted start beat on offer belongs to the oldest write not discarded
  task automatic note_offer();
    if (!(tx_valid && tx_sop) || tx_kind() != KindPosted) return;
    foreach (expected_writes[index]) begin
      if (expected_writes[index].discarded) continue;
      offered_valid = 1'b1;
      offered_seq = expected_writes[index].seq;
      offered_last = expected_writes[index].offset + int'(tx_data[9:0]) ==
          expected_writes[index].length;
      break;
    end
  endtask

  // Kind of the TLP whose start beat is on the TX stream
  function automatic int tx_kind();
    if (tx_data[28:24] != `IPN_TYPE_MEM) return KindCpl;
    if (!tx_data[30]) return KindRead;
    return beat_is_msix() ? KindMsix : KindPosted;
  endfunction

  // Reset flush of the ingress side: everything allocated is dropped
  task automatic apply_flush();
    bit tx_posted_busy;
    tx_posted_busy = (rx_active && rx_kind == KindPosted) ||
        (tx_valid && tx_sop && tx_kind() == KindPosted);
    if (tx_posted_busy && !rx_flushed) flush_hits++;
    if (tx_posted_busy) begin
      rx_flushed  = 1'b1;
      sop_waiting = sop_waiting || (tx_valid && tx_sop && !tx_ready);
    end
    expected_writes.delete();
    retire_order.delete();
    pending_records.delete();
    pending_rows.delete();
    expected_doorbells.delete();
    expected_registers.delete();
    registers_out.delete();
    head_waits.delete();
    walk_on = 1'b0;
    walk_owed = 0;
  endtask

  // Reset of the egress port. The TX stream and the local completer restart and the
  // partner advertises its credits anew. Records still to be written by the ingress side
  // belong to dropped entries, so they are written but never expected at the head. The
  // arbiter takes new pieces, completions and MSI-X writes again in the first cycle after
  // the reset, so their expectations are dropped only while the reset is on.
  task automatic apply_egress_reset();
    rx_active = 1'b0;
    rx_flushed = 1'b0;
    sop_waiting = 1'b0;
    rx_dws.delete();
    rx_poison.delete();
    expected_writes.delete();
    retire_order.delete();
    expected_doorbells.delete();
    expected_cpls.delete();
    head_waits.delete();
    foreach (pending_records[index]) begin
      pending_records[index].dropped = 1'b1;
      if (egress_first) pending_records[index].fresh = 1'b0;
    end
    ph_used = 0;
    pd_used = 0;
    cplh_used = 0;
    cpld_used = 0;
    nph_used = 0;
    ph_limit = '0;
    pd_limit = '0;
    cplh_limit = '0;
    cpld_limit = '0;
    nph_limit = '0;
    for (int index = 0; index < 5; index++) credit_mode[index] = 0;
    // The partner advertises again after the reset, so each class may change to infinite
    if (!egress_rst_n) begin
      for (int index = 0; index < `IPN_CRED_CLASSES; index++) begin
        infinite[index] = ($urandom_range(4) == 0);
      end
    end
    rx_kind = KindPosted;
    if (!egress_rst_n) begin
      expected_reads.delete();
      expected_msixs.delete();
      accepted_returns.delete();
      cbuf_used = 0;
    end
  endtask

  // Credit releases and discard reports against the entries allocated so far. A lump
  // covers every entry allocated before this cycle. A discard report counts the sendable
  // entries of the lump and a write or marker whose record came for a flushed entry.
  task automatic check_release();
    int count = 0;
    int sendable = 0;
    int expected = 0;
    bit expected_cause;
    longint credits = 0;
    entry_t entry;

    if (dropping_last) begin
      while (outstanding.size() != 0 && outstanding[0].cycle < cycle) begin
        entry = outstanding.pop_front();
        count++;
        sendable += entry.sendable;
        credits += entry.credits;
        if (entry.sendable && offered_valid && entry.seq == offered_seq &&
            (ingress_alive_last || offered_last)) begin
          sendable--;
          started_discards++;
        end
      end
      offered_valid = 1'b0;
      if (count != 0) lumps++;
      dropped_records += count;
      if (ingress_alive_last && count != 0) begin
        if (!release_valid) fail("lump without a credit release");
        else if (release_ph != count || release_pd != credits) begin
          fail($sformatf("lump release %0d/%0d for %0d records holding %0d data credits",
                         release_ph, release_pd, count, credits));
        end
      end else begin
        // The ingress port restarts its credits from the initial values
        if (release_valid) begin
          fail(ingress_alive_last ? "credit release without a queued record" :
                                    "credit release to an ingress port in reset");
        end
        unreleased_ph_total += ingress_alive_last ? 0 : count;
        unreleased_pd_total += ingress_alive_last ? 0 : credits;
      end
    end

    expected = sendable + late_record_last;
    expected_cause = dropping_last ? ingress_alive_last : flush_cause_egress;
    discard_expected_total += expected;
    if (discard_valid != (expected != 0)) begin
      fail($sformatf("discard report %0d where %0d writes and markers were dropped",
                     discard_valid, expected));
    end else if (discard_valid) begin
      if (discard_count != expected) begin
        fail($sformatf("discard count %0d for %0d dropped writes and markers", discard_count,
                       expected));
      end
      if (discard_cause_egress != expected_cause) begin
        fail($sformatf("discard cause egress %0d, expected %0d", discard_cause_egress,
                       expected_cause));
      end
    end

    if (!dropping_last) begin
      if (release_valid) begin
        if (outstanding.size() == 0 || outstanding[0].cycle >= cycle) begin
          fail("credit release without a queued record");
        end else begin
          entry = outstanding.pop_front();
          if (offered_valid && entry.seq == offered_seq) offered_valid = 1'b0;
          if (release_ph != 1 || release_pd != entry.credits) begin
            fail($sformatf("release %0d/%0d for seq %0d with %0d data credits", release_ph,
                           release_pd, entry.seq, entry.credits));
          end
        end
      end
    end
  endtask

  // Register writes back to the ingress port
  localparam int WALK_BOUND = 72;
  localparam int DECISION_BOUND = 8;
  localparam int RESUME_CYCLES = 8;

  function automatic bit is_scratch(input int offset);
    return offset >= 'h40 && offset <= 'h4F;
  endfunction

  function automatic int later(input int first, input int second);
    return (first > second) ? first : second;
  endfunction

  // The retire count has taken the record with this seq
  // A walked write is due once the walk has read the flushed entries ahead of it, one per
  // cycle from the reset's first cycle. The retire count may still lack one retirement.
  function automatic int walk_due(input int seq);
    return walk_first + ((seq - walk_seq0) & 255) + DECISION_BOUND;
  endfunction

  function automatic bit retired(input int seq);
    int distance = (int'(retire_count) - seq) & 255;
    return distance != 0 && distance <= 128;
  endfunction

  function automatic bit scratch_dropped(input register_fields_t fields);
    foreach (dropped_scratch[index]) begin
      if (dropped_scratch[index] == fields) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int registers_queued();
    int count = 0;
    foreach (expected_registers[index]) count += !expected_registers[index].flushed;
    return count;
  endfunction

  task automatic drop_scratch(input register_t write);
    scratch_discards++;
    dropped_scratch.push_back(write.fields);
    if (dropped_scratch.size() > 64) void'(dropped_scratch.pop_front());
  endtask

  function automatic register_t pop_register();
    register_t write = expected_registers.pop_front();
    if (write.walked) begin
      walk_owed--;
      if (walk_owed == 0) walk_end = later(walk_end, cycle);
    end
    return write;
  endfunction

  // A record whose entry an egress reset flushed joins the walk while it may still run, and
  // otherwise leaves in the next cycle. Flushed scratchpad writes are dropped unless they are
  // fresh, and a reset that starts in the record's own cycle makes none fresh.
  task automatic take_register_record(input record_t record, input bit flushed);
    register_t write;
    write.fields = {record.offset[`IPN_BAR0_OFFSET_W-3:0], record.addr, record.last_be[3:0],
                    record.first_be[3:0]};
    write.seq = record.seq;
    write.arrival = cycle;
    write.due = -1;
    write.scratch = is_scratch(record.offset);
    write.flushed = flushed;
    write.walked = 1'b0;
    write.exact = 1'b0;
    write.fresh = record.fresh && !egress_first;
    write.holds = 1'b0;
    if (!flushed) begin
      expected_registers.push_back(write);
      return;
    end

    late_register_last = cycle;
    // One that comes in the reset's first cycle joins the walk that starts in that cycle
    if (egress_first && registers_queued() != 0) walk_on = 1'b1;
    if (walk_on) begin
      write.due = later(walk_due(record.seq), cycle + DECISION_BOUND);
      walk_end = later(walk_end, write.due);
      write.holds = write.fresh;
    end else begin
      write.due = cycle + 1;
      write.exact = 1'b1;
    end
    if (write.holds) begin
      fresh_joins++;
      fresh_joined = 1'b1;
    end
    if (write.scratch && !write.fresh) drop_scratch(write);
    else expected_registers.push_back(write);
  endtask

  // First cycle of an egress reset: every queued register record is walked, and the
  // scratchpad writes among them are dropped, with any fresh one of an earlier reset that
  // is still to leave
  task automatic start_walk();
    register_t kept[$];
    foreach (expected_registers[index]) begin
      register_t write = expected_registers[index];
      write.fresh = 1'b0;
      if (write.flushed && write.scratch) begin
        drop_scratch(write);
        continue;
      end
      if (!write.flushed) begin
        walk_on = 1'b1;
        write.flushed = 1'b1;
        write.due = walk_due(write.seq);
        if (write.scratch) begin
          drop_scratch(write);
          walk_end = later(walk_end, write.due);
          continue;
        end
        write.walked = 1'b1;
        walk_owed++;
      end
      kept.push_back(write);
    end
    expected_registers = kept;
    // The walk also reads every flushed entry behind the last register record
    if (walk_on) walk_end = later(walk_end, walk_due(int'(arrival_count)));
    if (walk_on) walks++;
  endtask

  task automatic take_register_write();
    register_fields_t seen = {register_offset, register_data, register_be};
    register_t write;
    int found = -1;

    foreach (expected_registers[index]) begin
      if (expected_registers[index].fields == seen) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      if (scratch_dropped(seen)) begin
        fail($sformatf("flushed scratchpad write of DW %03x came out", register_offset));
      end else begin
        fail($sformatf("register write of DW %03x without a record", register_offset));
      end
      return;
    end
    if (found > 0) begin
      fail($sformatf("register write of DW %03x came out ahead of %0d earlier ones",
                     register_offset, found));
      repeat (found) void'(pop_register());
    end

    write = pop_register();
    if (write.flushed && write.scratch) begin
      if (write.exact) scratch_kept_at_once++;
      else scratch_kept_walked++;
    end
    if (!write.flushed) begin
      registers_seen++;
      registers_out.push_back('{seq: write.seq, out: cycle});
    end else if (write.walked) begin
      registers_walked++;
    end else if (write.exact) begin
      registers_at_once++;
    end else begin
      registers_joined++;
    end
    if (write.exact && cycle != write.due) begin
      fail($sformatf("flushed register write of DW %03x out %0d cycles after its record, not %0d",
                     register_offset, cycle - write.arrival, write.due - write.arrival));
    end else if (write.due >= 0 && cycle > write.due) begin
      fail($sformatf("flushed register write of DW %03x out in cycle %0d, %0d at the latest",
                     register_offset, cycle, write.due));
    end
  endtask

  // Writes past their last cycle are lost. A write leaves in the cycle before the retire
  // count takes its record.
  task automatic check_register_times();
    register_t write;
    while (expected_registers.size() != 0 && expected_registers[0].due >= 0 &&
           expected_registers[0].due < cycle) begin
      write = pop_register();
      fail($sformatf("flushed register write of DW %03x (record in cycle %0d) lost",
                     write.fields[72+:`IPN_BAR0_OFFSET_W-2], write.arrival));
    end
    while (registers_out.size() != 0 && retired(registers_out[0].seq)) begin
      if (registers_out[0].out != cycle - 1) begin
        fail($sformatf("register write of seq %0d out in cycle %0d, its record retired in %0d",
                       registers_out[0].seq, registers_out[0].out, cycle - 2));
      end
      void'(registers_out.pop_front());
    end
    for (int index = expected_registers.size() - 1; index >= 0; index--) begin
      if (!expected_registers[index].flushed && retired(expected_registers[index].seq)) begin
        fail($sformatf("register record of seq %0d retired without its write",
                       expected_registers[index].seq));
        expected_registers.delete(index);
      end
    end
  endtask

  // Pending, walk and clear flags. Away from resets and register traffic both flags must be
  // low, so neither can simply stay high.
  task automatic check_register_flags();
    bit owed = expected_registers.size() != 0;
    bit out = register_valid || register_valid_last;
    bit sendable_record = rec_wr_valid &&
        (rec_wr_kind == `IPN_PREC_FORWARD || rec_wr_kind == `IPN_PREC_DOORBELL);
    bit quiet = !owed && !out && !(rec_wr_valid && rec_wr_kind == `IPN_PREC_REGISTER) &&
        cycle > walk_first + WALK_BOUND + DECISION_BOUND && cycle > walk_end + DECISION_BOUND &&
        cycle > late_register_last + DECISION_BOUND + 1 && ingress_rst_n && ingress_alive_last;

    if ((owed || out) && !register_pending) begin
      fail("register write queued or in the output register without the pending flag");
    end
    if (out && !register_walk) fail("register_walk low around a register write");
    if (quiet && register_pending) fail("register_pending set with no register write about");
    if (quiet && register_walk) fail("register_walk set with no walk and no register write");
    if (records_clear != (send_empty && !register_pending && !sendable_record)) begin
      fail($sformatf("records_clear %0d with send_empty %0d, register_pending %0d, record %0d",
                     records_clear, send_empty, register_pending, sendable_record));
    end
  endtask

  // While walked writes are owed the queue is not empty. A forwarded write is kept off the
  // head from the cycle after a fresh register write joins the walk until that write has
  // left, and traffic that waited behind the walk reaches the head within RESUME_CYCLES of
  // its end.
  task automatic check_walk();
    bit holding = 1'b0;
    if (!walk_on) return;
    foreach (expected_registers[index]) begin
      if (expected_registers[index].holds && expected_registers[index].arrival < cycle) begin
        holding = 1'b1;
      end
    end
    if (holding) begin
      if (retire_order.size() != 0) forward_holds++;
      if (head_valid) fail("forwarded write offered while a fresh register write is in the walk");
    end
    if (walk_owed != 0) begin
      if (cycle > walk_first) begin
        if (send_empty) fail("send_empty set while the walk runs");
        if (!register_walk) fail("register_walk low while the walk runs");
      end
      return;
    end
    if (cycle == walk_end) begin
      resume_armed = retire_order.size() != 0;
      resume_seen = 1'b0;
    end else if (cycle > walk_end && cycle <= walk_end + RESUME_CYCLES) begin
      resume_seen = resume_seen || head_valid;
      if (cycle == walk_end + RESUME_CYCLES && resume_armed) begin
        resume_checks++;
        if (!resume_seen) begin
          fail($sformatf("no head within %0d cycles of the walk's end in cycle %0d",
                         RESUME_CYCLES, walk_end));
        end
      end
    end
  endtask

  // A forwarded write whose record comes with every earlier entry retired reaches the head
  // within HEAD_CYCLES, also while a walk runs, since the prefetch then takes the record from
  // the write port. A fresh register write in the walk may hold it until the walk's end.
  task automatic expect_head(input int seq);
    // The queue's own walk flag only sorts the cases for the counts
    head_waits.push_back('{seq: seq, due: cycle + HEAD_CYCLES,
                           in_walk: u_queue.walk_active_reg});
  endtask

  task automatic check_heads();
    head_wait_t waiting[$];
    foreach (head_waits[index]) begin
      if (head_valid && int'(head_seq) == head_waits[index].seq) begin
        head_checks++;
        bypass_checks += head_waits[index].in_walk;
      end else if (fresh_joined && cycle <= walk_end + RESUME_CYCLES) begin
        continue;
      end else if (cycle >= head_waits[index].due) begin
        fail($sformatf("forwarded write of seq %0d with nothing ahead not at the head by cycle %0d",
                       head_waits[index].seq, head_waits[index].due));
      end else begin
        waiting.push_back(head_waits[index]);
      end
    end
    head_waits = waiting;
  endtask

  // Main loop: inputs at the falling edge, results half a cycle later
  initial begin
    cpl_t next_cpl;
    bit cpl_pending;
    int cpl_gap;
    int ready_mode;
    int mps_timer;
    int bme_timer;
    record_t record;
    read_t next_read;
    bit read_pending;
    int read_gap;
    return_t next_return;
    bit return_pending;
    int return_gap;
    msix_t next_msix;
    bit msix_pending;
    int msix_gap;
    int burst_total;

    read_pending = 1'b0;
    read_gap = 0;
    return_pending = 1'b0;
    return_gap = 0;
    msix_pending = 1'b0;
    msix_gap = 0;
    burst_total = 0;
    cpl_pending = 1'b0;
    cpl_gap = 0;
    ready_mode = 0;
    mps_timer = 0;
    bme_timer = 2000;

    mps_history = new[MAX_CYCLES + 2];
    bme_history = new[MAX_CYCLES + 2];
    posted_sop_cycles = '{0, 0, 0};
    cfg_bus = $urandom();
    cfg_device = $urandom();
    for (int index = 0; index < `IPN_CRED_CLASSES; index++) begin
      infinite[index] = ($urandom_range(4) == 0);
    end
    npd_limit = 16'(`IPN_INIT_NPD);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (1) begin
      @(negedge clk);
      cycle++;
      if (cycle >= MAX_CYCLES) begin
        fail("watchdog: the run did not drain");
        break;
      end

      // Default inputs
      alloc_valid  = 1'b0;
      pay_wr_valid = 1'b0;
      rec_wr_valid = 1'b0;

      // Config shadow
      if (mps_timer == 0) begin
        cfg_mps = ($urandom_range(5) == 0) ? $urandom_range(2, 7) : $urandom_range(1);
        mps_timer = $urandom_range(60, 400);
      end
      mps_timer--;
      if (bme_timer == 0 && stimulus_on) begin
        bme_low_left = $urandom_range(3, 40);
        bme_timer = $urandom_range(1500, 4000);
      end
      bme_timer--;
      cfg_bme = (bme_low_left == 0);
      if (bme_low_left > 0) bme_low_left--;
      mps_history[cycle] = cfg_mps;
      bme_history[cycle] = cfg_bme;

      release_credits();

      if (cycle % 3000 == 0) ready_mode = $urandom_range(2);
      if (!stimulus_on) ready_mode = 0;
      tx_ready = (ready_mode == 0) ? ($urandom_range(9) != 0) :
          (ready_mode == 1) ? $urandom_range(1) : ($urandom_range(4) == 0);
      if (burst_phase != 0) tx_ready = 1'b1;

      // Edge phases: completions of both sources, read pieces, then posted and MSI-X
      // writes, each waiting for one credit at a time, so a stale check of the last grant
      // would overdraw
      if (burst_phase == 4) begin
        if (cplh_limit == 12'(cplh_used)) cplh_limit = cplh_limit + 12'd1;
        if (int'(16'(cpld_limit - 16'(cpld_used))) < 4) cpld_limit = cpld_limit + 16'd1;
      end
      if (burst_phase == 5 && nph_limit == 12'(nph_used)) nph_limit = nph_limit + 12'd1;
      if (burst_phase == 6 && int'(16'(pd_limit - 16'(pd_used))) < 16) pd_limit = pd_limit + 16'd1;

      // Flush, mostly while a posted TLP is on the wire
      if (flush_left == 0 && egress_reset_left == 0 && egress_rst_n && stimulus_on &&
          flush_count < 40 &&
          ($urandom_range(2999) == 0 ||
           (rx_active && rx_kind == KindPosted && $urandom_range(199) == 0))) begin
        flush_left = $urandom_range(1, 4);
        flush_count++;
      end
      ingress_rst_n = (flush_left == 0);

      // Egress port reset, mostly with traffic queued or on the wire. The ingress side
      // goes on allocating, and the queue drops for one more cycle after the reset.
      egress_tail = !egress_rst_n;
      if (egress_timer > 0) egress_timer--;
      // Resets alternate between a walk of two register records or more through 24 entries or
      // more, so that it runs well past the reset, and no walk. One walk in two sees only
      // forwarded writes come in, the other register writes as well. Most resets run past
      // their second cycle, so that entries allocated in them are fresh.
      if (egress_timer == 0 && egress_reset_left == 0 && flush_left == 0 && egress_rst_n &&
          writes_wanted() &&
          ((egress_resets % 2 == 0) ?
           registers_queued() >= 2 && ((arrival_count - retire_count) & 255) >= 24 :
           registers_queued() == 0) &&
          (((rx_active || head_valid) && $urandom_range(19) == 0) ||
           $urandom_range(999) == 0)) begin
        reset_kind = egress_resets % 4;
        egress_reset_left = (reset_kind == ResetWalkForward || $urandom_range(3) == 0) ?
            $urandom_range(1, 6) : $urandom_range(3, 8);
        egress_timer = $urandom_range(250, 700);
        egress_resets++;
        if (rx_active || outstanding.size() != 0) egress_hits++;
      end
      egress_rst_n = (egress_reset_left == 0);
      egress_tail = egress_tail && egress_rst_n;
      egress_second = egress_first;
      egress_first = !egress_rst_n && !egress_low_last;
      egress_low_last = !egress_rst_n;
      if (egress_first) begin
        fresh_joined = 1'b0;
        walk_forwards = 0;
        walk_first = cycle;
        walk_seq0 = int'(retire_count);
        walk_on = 1'b0;
        walk_owed = 0;
        walk_end = -1000;
        resume_armed = 1'b0;
      end
      // While a walk of the first kind runs after its reset, writes come slowly and the TX
      // stream is ready, so that most have nothing ahead of them and reach the head in time
      forward_walk = reset_kind == ResetWalkForward && walk_on && cycle <= walk_end &&
          egress_rst_n && !egress_tail;
      if (forward_walk) tx_ready = 1'b1;
      if (!egress_rst_n) tx_ready = 1'b0;

      if (flush_left == 0) begin
        // Payload rows, then the records behind them
        if (pending_rows.size() != 0) begin
          pay_wr_valid = 1'b1;
          pay_wr_row = pending_rows[0].row[7:0];
          pay_wr_data = pending_rows[0].data;
        end
        if (pending_records.size() != 0 && pending_records[0].ticket <= rows_written) begin
          if (pending_records[0].delay > 0) begin
            pending_records[0].delay--;
          end else begin
            record = pending_records[0];
            rec_wr_valid = 1'b1;
            rec_wr_seq = record.seq[7:0];
            rec_wr_kind = record.kind[1:0];
            rec_wr_addr = record.addr;
            rec_wr_length = record.length[9:0];
            rec_wr_first_be = record.first_be[3:0];
            rec_wr_last_be = record.last_be[3:0];
            rec_wr_tc = record.tc[2:0];
            rec_wr_attr = record.attr[2:0];
            rec_wr_offset = record.offset[`IPN_BAR0_OFFSET_W-3:0];
          end
        end
      end

      // Local completions
      if (!egress_rst_n) cpl_pending = 1'b0;
      // Sources are switched on and off in windows, so every pair of them meets alone
      if (cycle % 3000 == 1) begin
        for (int index = 0; index < 5; index++) source_on[index] = $urandom_range(2) != 0;
      end

      if (!cpl_pending && egress_rst_n && (burst_phase == 0 ?
          stimulus_on && source_on[1] && cpls_made < CPLS :
          burst_running && burst_left > 0 && burst_phase == 4)) begin
        if (cpl_gap == 0 || burst_phase != 0) begin
          next_cpl = draw_cpl();
          if (burst_phase != 0) begin
            next_cpl.stamp_en = 1'b0;
            burst_left--;
          end
          cpl_pending = 1'b1;
          cpls_made++;
        end else begin
          cpl_gap--;
        end
      end
      if (cpl_pending) drive_cpl(next_cpl);
      else cpl_valid = 1'b0;

      // Read pieces, returned completions and MSI-X writes. A burst offers them back to
      // back, one per cycle.
      if (!egress_rst_n) begin
        read_pending   = 1'b0;
        return_pending = 1'b0;
        msix_pending   = 1'b0;
      end
      if (!read_pending && egress_rst_n && (burst_phase == 0 ? stimulus_on && source_on[2] && reads_made < READS :
                                            burst_running && burst_left > 0 &&
                                            (burst_phase == 1 || burst_phase == 3 ||
                                             burst_phase == 5))) begin
        if (read_gap == 0 || burst_phase != 0) begin
          next_read = draw_read();
          read_pending = 1'b1;
          reads_made++;
          if (burst_phase != 0) burst_left--;
        end else begin
          read_gap--;
        end
      end
      if (read_pending) drive_read(next_read);
      else piece_valid = 1'b0;

      if (!return_pending && egress_rst_n &&
          (burst_phase == 0 ? stimulus_on && source_on[3] && returns_made < RETURNS :
           burst_running && burst_left > 0 &&
           (burst_phase == 2 || burst_phase == 3 || burst_phase == 4))) begin
        if (return_gap == 0 || burst_phase != 0) begin
          if (draw_return(next_return, burst_phase != 0)) begin
            return_pending = 1'b1;
            returns_made++;
            if (burst_phase != 0) burst_left--;
          end
        end else begin
          return_gap--;
        end
      end
      if (return_pending) drive_return(next_return);
      else rcpl_valid = 1'b0;

      if (!msix_pending && egress_rst_n &&
          (burst_phase == 0 ? stimulus_on && source_on[4] && msixs_made < MSIXS :
           burst_running && burst_left > 0 && (burst_phase == 3 || burst_phase == 6) &&
           $urandom_range(3) == 0)) begin
        if (msix_gap == 0 || burst_phase != 0) begin
          next_msix = draw_msix();
          msix_pending = 1'b1;
          msixs_made++;
          if (burst_phase != 0) burst_left--;
        end else begin
          msix_gap--;
        end
      end
      msix_valid = msix_pending;
      if (msix_pending) begin
        msix_addr = next_msix.addr;
        msix_data = next_msix.data;
      end

      // New ingress writes
      if (flush_left == 0 && ((stimulus_on && source_on[0] && writes_wanted()) ||
                              (burst_running && burst_phase == 6 && burst_left > 0)) &&
          $urandom_range(forward_walk ? 5 : 2) == 1 &&
          pending_rows.size() < 12) begin
        make_record();
      end else begin
        #1;
      end

      // Results of this cycle
      if (alloc_valid && alloc_ok) begin
        id_of_seq[alloc_seq] = next_id - 1;
        if (!egress_rst_n || egress_tail) egress_drop_allocs++;
      end
      if (pay_wr_valid) begin
        void'(pending_rows.pop_front());
        rows_written++;
      end
      late_record  = 1'b0;
      if (rec_wr_valid) begin
        record = pending_records.pop_front();
        if (record.dropped || !ingress_rst_n || !egress_rst_n || egress_tail) begin
          late_record = (record.kind == `IPN_PREC_FORWARD) || (record.kind == `IPN_PREC_DOORBELL);
          late_records += late_record;
          // The walk runs on to the last flushed entry, so every late record can keep it
          if (walk_on && ingress_rst_n) walk_end = later(walk_end, cycle + DECISION_BOUND);
        end else if ((record.kind == `IPN_PREC_FORWARD) || (record.kind == `IPN_PREC_DOORBELL)) begin
          foreach (outstanding[index]) begin
            if (outstanding[index].seq == record.seq) outstanding[index].sendable = 1'b1;
          end
        end
        if (record.kind == `IPN_PREC_FORWARD && !record.dropped) begin
          expected_writes.push_back('{id: id_of_seq[record.seq], seq: record.seq,
                                      length: record.length, offset: 0, discarded: 1'b0});
          retire_order.push_back(record.seq);
          if (ingress_rst_n && egress_rst_n && !egress_tail &&
              int'(retire_count) == record.seq) begin
            expect_head(record.seq);
          end
        end else if (record.kind == `IPN_PREC_DOORBELL && !record.dropped) begin
          expected_doorbells.push_back(record.addr[31:0]);
        end else if (record.kind == `IPN_PREC_REGISTER && ingress_rst_n) begin
          take_register_record(record, record.dropped || !egress_rst_n || egress_tail);
        end
      end
      if (cpl_valid && cpl_ready) begin
        expected_cpls.push_back(next_cpl);
        cpl_pending = 1'b0;
        cpl_gap = $urandom_range(0, 30);
      end
      if (piece_valid && piece_ready) begin
        if (!bme_history[cycle-1]) fail("piece issued while Bus Master Enable was clear");
        next_read.taken_at = ready_cycles;
        expected_reads.push_back(next_read);
        read_pending = 1'b0;
        read_gap = ($urandom_range(1) == 0) ? 0 : $urandom_range(0, 25);
      end
      if (rcpl_valid && rcpl_ready) begin
        accepted_returns.push_back(next_return);
        return_pending = 1'b0;
        return_gap = ($urandom_range(3) == 0) ? 0 : $urandom_range(0, 25);
      end
      if (msix_valid && msix_ready) begin
        expected_msixs.push_back(next_msix);
        msix_pending = 1'b0;
        msix_gap = $urandom_range(0, 60);
      end
      if (rcpl_sent) take_sent();
      if (cbuf_rd_en) check_cbuf_read();

      // Queue outputs. The queue takes no retirement while it drops.
      if (head_retire && egress_rst_n && !egress_tail) begin
        if (retire_order.size() == 0 || retire_order[0] != head_seq) begin
          fail($sformatf("retirement of seq %0d out of order", head_seq));
        end else begin
          void'(retire_order.pop_front());
        end
        if (head_discard) begin
          bme_discards++;
          if (!window_has_bme(posted_sop_cycles[0] - 1, 1'b0)) begin
            fail("write discarded while Bus Master Enable was set");
          end
          foreach (expected_writes[index]) begin
            if (expected_writes[index].seq == head_seq) expected_writes[index].discarded = 1'b1;
          end
          if (expected_writes.size() != 0 && expected_writes[0].discarded && !tx_valid &&
              !rx_active) begin
            void'(expected_writes.pop_front());
          end
        end
      end
      if (bme_discard != (head_retire && head_discard)) fail("BME discard pulse mismatch");
      if (doorbell_valid) begin
        doorbells_seen++;
        if (walk_owed != 0) fail("doorbell rung while walked register writes are owed");
        if (expected_doorbells.size() == 0) fail("doorbell without a marker");
        else if (expected_doorbells.pop_front() != doorbell_bits) fail("doorbell bits differ");
      end
      // The queue's own flags only count the register writes and rings held at the head
      register_head_now = u_queue.walk_busy && u_queue.head_present &&
          (u_queue.head_kind_reg == `IPN_PREC_REGISTER ||
           u_queue.head_kind_reg == `IPN_PREC_DOORBELL);
      if (register_head_now && !register_head_last) register_heads_held++;
      register_head_last = register_head_now;
      if (register_valid) take_register_write();
      check_register_times();
      check_register_flags();
      check_walk();
      check_heads();
      if (egress_first) start_walk();
      register_valid_last = register_valid;
      if (release_valid) begin
        release_ph_total += release_ph;
        release_pd_total += release_pd;
        if (dropping_last) lump_ph_total += release_ph;
      end
      if (discard_valid) discard_total += discard_count;
      check_release();

      note_offer();
      if (tx_valid && tx_ready) take_beat();
      if (tx_ready) ready_cycles++;
      if (burst_running && burst_phase <= 3 && (burst_seen > 0 || (tx_valid && tx_sop))) begin
        burst_cycles[burst_phase-1]++;
        if (!tx_valid) burst_idle[burst_phase-1]++;
      end
      if (burst_running && burst_left == 0 && (burst_seen == burst_total || burst_phase == 6)) begin
        burst_running = 1'b0;
      end
      if (flush_left > 0) begin
        apply_flush();
        flush_left--;
      end
      if (!egress_rst_n || egress_tail) apply_egress_reset();
      if (egress_reset_left > 0) egress_reset_left--;
      dropping_last = !ingress_rst_n || !egress_rst_n || egress_tail;
      ingress_alive_last = ingress_rst_n;
      late_record_last = late_record;
      if (dropping_last) flush_cause_egress = ingress_rst_n;

      // Stop the stimulus, wait for everything to drain, then run the three bursts (read
      // pieces, returned completions of one beat, and a mix with MSI-X writes) and the three
      // edge phases
      if (!writes_wanted() && cpls_made >= CPLS && reads_made >= READS &&
          returns_made >= RETURNS && msixs_made >= MSIXS) begin
        stimulus_on = 1'b0;
      end
      if (!stimulus_on && !cpl_pending && pending_rows.size() == 0 &&
          pending_records.size() == 0 && !head_valid && arrival_count == retire_count &&
          !tx_valid && !rx_active && builder_idle && expected_cpls.size() == 0 &&
          !read_pending && !return_pending && !msix_pending && expected_reads.size() == 0 &&
          accepted_returns.size() == 0 && expected_msixs.size() == 0 && !burst_running &&
          !late_record_last) begin
        // The last record or row of this cycle must not be written again while we wait, and
        // the discard report of a late record is checked in the cycle after it, not skipped
        alloc_valid  = 1'b0;
        pay_wr_valid = 1'b0;
        rec_wr_valid = 1'b0;
        if (burst_phase == 6) begin
          repeat (4) @(negedge clk);
          break;
        end
        repeat (8) @(negedge clk);
        burst_phase++;
        burst_running = 1'b1;
        burst_total = BURST;
        burst_left = BURST;
        burst_seen = 0;
        ph_limit = ph_used + 12'd200;
        pd_limit = pd_used + 16'd2000;
        nph_limit = nph_used + 12'd200;
        cplh_limit = cplh_used + 12'd200;
        cpld_limit = cpld_used + 16'd2000;
        if (burst_phase == 4) begin
          infinite[`IPN_CRED_CPLH] = 1'b0;
          infinite[`IPN_CRED_CPLD] = 1'b0;
          cplh_limit = cplh_used;
          cpld_limit = cpld_used;
        end
        if (burst_phase == 5) begin
          infinite[`IPN_CRED_NPH] = 1'b0;
          nph_limit = nph_used;
        end
        if (burst_phase == 6) begin
          infinite[`IPN_CRED_PH] = 1'b0;
          infinite[`IPN_CRED_PD] = 1'b0;
          pd_limit = pd_used;
        end
      end
    end

    // Final accounting
    while (expected_writes.size() != 0 && expected_writes[0].discarded) begin
      void'(expected_writes.pop_front());
    end
    if (expected_writes.size() != 0) fail($sformatf("%0d writes never sent", expected_writes.size()));
    if (expected_doorbells.size() != 0) fail("doorbells never rung");
    if (expected_registers.size() != 0) fail("register writes never applied");
    if (registers_seen == 0 || registers_walked == 0 || registers_at_once == 0 ||
        scratch_discards == 0 || resume_checks == 0) begin
      fail($sformatf({"register writes: %0d at the head, %0d walked, %0d alone after a flush, ",
                      "%0d scratchpad writes dropped, %0d walks followed by traffic"},
                     registers_seen, registers_walked, registers_at_once, scratch_discards,
                     resume_checks));
    end
    if (scratch_kept_walked == 0 || scratch_kept_at_once == 0 || fresh_joins == 0 ||
        forward_holds == 0 || register_heads_held == 0 || bypass_checks == 0) begin
      fail($sformatf({"fresh scratchpad writes kept %0d through a walk and %0d alone, ",
                      "%0d fresh register writes joined a walk and held a write %0d cycles, ",
                      "%0d register writes and rings held at the head, %0d heads in a walk"},
                     scratch_kept_walked, scratch_kept_at_once, fresh_joins, forward_holds,
                     register_heads_held, bypass_checks));
    end
    if (expected_cpls.size() != 0) fail("completions never sent");
    if (release_ph_total + unreleased_ph_total != alloc_total) begin
      fail($sformatf("released %0d headers (and %0d dropped by an ingress reset) for %0d entries",
                     release_ph_total, unreleased_ph_total, alloc_total));
    end
    if (release_pd_total + unreleased_pd_total != alloc_credit_total) begin
      fail($sformatf("released %0d data credits (and %0d dropped by an ingress reset) for %0d",
                     release_pd_total, unreleased_pd_total, alloc_credit_total));
    end
    if (lump_ph_total + unreleased_ph_total != dropped_records) begin
      fail("the lump releases and the ingress-reset drops differ from the dropped records");
    end
    if (discard_total != discard_expected_total) begin
      fail($sformatf("%0d discards reported for %0d dropped writes and markers", discard_total,
                     discard_expected_total));
    end
    if (outstanding.size() != 0) begin
      fail($sformatf("%0d records never released", outstanding.size()));
    end
    if (egress_resets == 0 || egress_drop_allocs == 0) begin
      fail("no allocation while the egress port was in reset");
    end
    if (late_records == 0) fail("no write or marker record came for a flushed entry");
    if (tlps_checked < MIN_TLPS) begin
      fail($sformatf("only %0d TLPs checked, %0d needed", tlps_checked, MIN_TLPS));
    end
    if (flush_hits == 0) fail("no flush hit a TLP on the wire");
    if (read_tlps < READS / 2 || return_tlps < RETURNS / 2 || msix_tlps < MSIXS / 2) begin
      fail($sformatf("too few new-source TLPs checked: %0d MRd, %0d returned, %0d MSI-X",
                     read_tlps, return_tlps, msix_tlps));
    end
    if (poisoned_returns == 0) fail("no poisoned returned completion was checked");
    for (int high = 0; high < 4; high++) begin
      if (cpl_tag_classes[high] == 0 || return_tag_classes[high] == 0) begin
        fail($sformatf("T9 and T8 of %0d: %0d local and %0d returned completions checked", high,
                       cpl_tag_classes[high], return_tag_classes[high]));
      end
    end
    // A taken piece waits at most for a five-beat TLP ahead of it in the builder, that
    // TLP's preload cycle, and the output register
    if (read_wait_max > 8) begin
      fail($sformatf("an MRd started %0d TX-ready cycles after its piece, 8 at most",
                     read_wait_max));
    end
    for (int phase = 0; phase < 3; phase++) begin
      if (burst_cycles[phase] < BURST || burst_idle[phase] != 0) begin
        fail($sformatf("burst %0d took %0d cycles with %0d idle for %0d TLPs", phase + 1,
                       burst_cycles[phase], burst_idle[phase], BURST));
      end
    end
    if (bme_discards == 0) fail("no write was discarded by Bus Master Enable");

    $display("tlps %0d (posted %0d, completions %0d, flushed %0d), flushes %0d hitting %0d",
             tlps_checked, posted_tlps, cpl_tlps, poisoned_tlps, flush_count, flush_hits);
    $display("bme discards %0d, doorbells %0d, pieces with MPS changed in window %0d, cycles %0d",
             bme_discards, doorbells_seen, mixed_mps_writes, cycle);
    $display("register writes %0d at the head, %0d walked in %0d walks, %0d alone and %0d %s",
             registers_seen, registers_walked, walks, registers_at_once, registers_joined,
             "in a walk after a flush");
    $display("flushed scratchpad writes dropped %0d, walks followed by traffic %0d",
             scratch_discards, resume_checks);
    $display("fresh scratchpad writes kept %0d through a walk and %0d alone after a flush",
             scratch_kept_walked, scratch_kept_at_once);
    $display("fresh register writes in a walk %0d, holding a forwarded write %0d cycles",
             fresh_joins, forward_holds);
    $display("register writes and rings held by a walk %0d, heads in time %0d (%0d in a walk)",
             register_heads_held, head_checks, bypass_checks);
    $display("egress resets %0d (%0d with traffic), %0d allocations dropped, %0d lumps of %0d",
             egress_resets, egress_hits, egress_drop_allocs, lumps, dropped_records);
    $display("discards %0d, of which %0d came with a record after the flush", discard_total,
             late_records);
    $display("started writes left out of a reset discard %0d", started_discards);
    $display("MRd %0d, returned %0d (poisoned %0d, reported sent %0d, rows read %0d), MSI-X %0d",
             read_tlps, return_tlps, poisoned_returns, returns_sent, cbuf_reads, msix_tlps);
    $display("local completions by T9 and T8: %0d, %0d, %0d, %0d; returned: %0d, %0d, %0d, %0d",
             cpl_tag_classes[0], cpl_tag_classes[1], cpl_tag_classes[2], cpl_tag_classes[3],
             return_tag_classes[0], return_tag_classes[1], return_tag_classes[2],
             return_tag_classes[3]);
    $display("an MRd started at most %0d TX-ready cycles after its piece was taken",
             read_wait_max);
    $display("bursts of %0d TLPs: %0d, %0d and %0d cycles, %0d, %0d and %0d idle", BURST,
             burst_cycles[0], burst_cycles[1], burst_cycles[2], burst_idle[0], burst_idle[1],
             burst_idle[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("builder test failed");
    end
    $finish;
  end

endmodule
