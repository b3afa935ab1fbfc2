// Read issue unit testbench: non-posted queue and splitter of one direction

`include "ipn_defs.vh"

module tb;

  // Run size and stimulus knobs (plusargs)
  int reads_wanted = 2500;
  int max_cycles = 400000;
  bit knob_stamps = 1'b0;
  bit knob_tight = 1'b0;
  bit knob_mrrs_change = 1'b0;
  bit knob_completer_reset = 1'b0;
  bit knob_bus_master = 1'b0;
  bit knob_containment = 1'b0;
  bit knob_end = 1'b0;
  bit knob_requester_reset = 1'b0;
  bit knob_ext_tag = 1'b0;
  int ready_mode = 0;
  int trace_from = -1;
  int trace_to = -1;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic x_port_rst_n = 1'b1;
  logic y_port_rst_n = 1'b1;
  wire req_rst_n = rst_n & x_port_rst_n;
  wire cpl_rst_n = rst_n & y_port_rst_n;

  always #2 clk = ~clk;

  // Push side
  logic                                  push_valid = 1'b0;
  logic [                 `IPN_ADDR_W-1:0] push_addr = '0;
  logic [                  `IPN_LEN_W-1:0] push_length = '0;
  logic [                   `IPN_BE_W-1:0] push_first_be = '0;
  logic [                   `IPN_BE_W-1:0] push_last_be = '0;
  logic [                  `IPN_RID_W-1:0] push_requester_id = '0;
  logic [              `IPN_REQ_TAG_W-1:0] push_tag = '0;
  logic [                   `IPN_TC_W-1:0] push_tc = '0;
  logic [                 `IPN_ATTR_W-1:0] push_attr = '0;
  logic [                  `IPN_SEQ_W-1:0] push_stamp = '0;
  logic                                  push_window = 1'b0;
  logic                                  push_epoch = 1'b0;

  // Queue to splitter
  wire                                   head_valid;
  wire  [                 `IPN_ADDR_W-1:0] head_addr;
  wire  [                  `IPN_LEN_W-1:0] head_length;
  wire  [                   `IPN_BE_W-1:0] head_first_be;
  wire  [                   `IPN_BE_W-1:0] head_last_be;
  wire  [                  `IPN_RID_W-1:0] head_requester_id;
  wire  [              `IPN_REQ_TAG_W-1:0] head_tag;
  wire  [                   `IPN_TC_W-1:0] head_tc;
  wire  [                 `IPN_ATTR_W-1:0] head_attr;
  wire  [                  `IPN_SEQ_W-1:0] head_stamp;
  wire                                   head_window;
  wire                                   head_epoch;
  wire                                   head_pop;
  wire  [                `IPN_WINDOWS-1:0] queued_window_busy;
  wire  [                `IPN_NPQ_IDX_W:0] queued_count;

  // Ordering and the completer port
  logic [                  `IPN_SEQ_W-1:0] fwd_retire_count = '0;
  logic [                  `IPN_SEQ_W-1:0] fwd_arrival_count = '0;
  logic [                 `IPN_MRRS_W-1:0] cfg_mrrs = '0;
  logic                                  cfg_bme = 1'b1;
  logic                                  cfg_ext_tag = 1'b1;
  logic                                  containment = 1'b0;

  // Egress
  wire                                   piece_valid;
  logic                                  piece_ready = 1'b0;
  wire  [                 `IPN_ADDR_W-1:0] piece_addr;
  wire  [                  `IPN_LEN_W-1:0] piece_length;
  wire  [                   `IPN_BE_W-1:0] piece_first_be;
  wire  [                   `IPN_BE_W-1:0] piece_last_be;
  wire  [                  `IPN_TAG_W-1:0] piece_tag;
  wire  [                   `IPN_TC_W-1:0] piece_tc;
  wire  [                 `IPN_ATTR_W-1:0] piece_attr;

  // Tracker
  logic                                  alloc_tag_valid = 1'b0;
  logic [                  `IPN_TAG_W-1:0] alloc_tag = '0;
  logic [               `IPN_GRANULE_W:0] free_granules = '0;
  logic [                 `IPN_PIECE_W:0] free_pieces = '0;
  logic                                  short_room = 1'b0;
  wire                                   alloc_ext_tag;
  wire                                   alloc_valid;
  wire                                   alloc_dead;
  wire  [                 `IPN_ADDR_W-1:0] alloc_addr;
  wire  [                  `IPN_LEN_W-1:0] alloc_length;
  wire  [                   `IPN_BE_W-1:0] alloc_first_be;
  wire  [                   `IPN_BE_W-1:0] alloc_last_be;
  wire  [            `IPN_REQ_BYTES_W-1:0] alloc_bytes;
  wire  [   `IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules;
  wire  [            `IPN_REQ_BYTES_W-1:0] alloc_remaining;
  wire                                   alloc_first;
  wire                                   alloc_last;
  wire  [           `IPN_REQ_SERIAL_W-1:0] alloc_serial;
  wire  [                  `IPN_RID_W-1:0] alloc_requester_id;
  wire  [              `IPN_REQ_TAG_W-1:0] alloc_orig_tag;
  wire  [                   `IPN_TC_W-1:0] alloc_tc;
  wire  [                 `IPN_ATTR_W-1:0] alloc_attr;
  wire                                   alloc_window;
  wire                                   alloc_epoch;
  logic                                  end_valid = 1'b0;
  logic [           `IPN_REQ_SERIAL_W-1:0] end_serial = '0;

  wire                                   np_release_valid;
  wire  [                `IPN_WINDOWS-1:0] queue_window_busy;
  wire                                   queue_empty;

  ipn_np_queue u_queue (
      .clk              (clk),
      .req_rst_n        (req_rst_n),
      .push_valid       (push_valid),
      .push_addr        (push_addr),
      .push_length      (push_length),
      .push_first_be    (push_first_be),
      .push_last_be     (push_last_be),
      .push_requester_id(push_requester_id),
      .push_tag         (push_tag),
      .push_tc          (push_tc),
      .push_attr        (push_attr),
      .push_stamp       (push_stamp),
      .push_window      (push_window),
      .push_epoch       (push_epoch),
      .head_valid       (head_valid),
      .head_addr        (head_addr),
      .head_length      (head_length),
      .head_first_be    (head_first_be),
      .head_last_be     (head_last_be),
      .head_requester_id(head_requester_id),
      .head_tag         (head_tag),
      .head_tc          (head_tc),
      .head_attr        (head_attr),
      .head_stamp       (head_stamp),
      .head_window      (head_window),
      .head_epoch       (head_epoch),
      .head_pop         (head_pop),
      .window_busy      (queued_window_busy),
      .count            (queued_count)
  );

  ipn_splitter u_splitter (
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
      .head_stamp           (head_stamp),
      .head_window          (head_window),
      .head_epoch           (head_epoch),
      .head_pop             (head_pop),
      .queued_window_busy   (queued_window_busy),
      .queued_count         (queued_count),
      .fwd_retire_count     (fwd_retire_count),
      .fwd_arrival_count    (fwd_arrival_count),
      .cpl_cfg_mrrs         (cfg_mrrs),
      .cpl_cfg_bus_master_en(cfg_bme),
      .cpl_cfg_ext_tag_en   (cfg_ext_tag),
      .containment          (containment),
      .piece_valid          (piece_valid),
      .piece_ready          (piece_ready),
      .piece_addr           (piece_addr),
      .piece_length         (piece_length),
      .piece_first_be       (piece_first_be),
      .piece_last_be        (piece_last_be),
      .piece_tag            (piece_tag),
      .piece_tc             (piece_tc),
      .piece_attr           (piece_attr),
      .alloc_tag_valid      (alloc_tag_valid),
      .alloc_tag            (alloc_tag),
      .free_granules        (free_granules),
      .free_pieces          (free_pieces),
      .short_room           (short_room),
      .alloc_ext_tag        (alloc_ext_tag),
      .alloc_valid          (alloc_valid),
      .alloc_dead           (alloc_dead),
      .alloc_addr           (alloc_addr),
      .alloc_length         (alloc_length),
      .alloc_first_be       (alloc_first_be),
      .alloc_last_be        (alloc_last_be),
      .alloc_bytes          (alloc_bytes),
      .alloc_granules       (alloc_granules),
      .alloc_remaining      (alloc_remaining),
      .alloc_first          (alloc_first),
      .alloc_last           (alloc_last),
      .alloc_serial         (alloc_serial),
      .alloc_requester_id   (alloc_requester_id),
      .alloc_orig_tag       (alloc_orig_tag),
      .alloc_tc             (alloc_tc),
      .alloc_attr           (alloc_attr),
      .alloc_window         (alloc_window),
      .alloc_epoch          (alloc_epoch),
      .end_valid            (end_valid),
      .end_serial           (end_serial),
      .np_release_valid     (np_release_valid),
      .queue_window_busy    (queue_window_busy),
      .queue_empty          (queue_empty)
  );

  // ------------------------------------------------------------------
  // Reference model of the requests

  typedef struct {
    int id;
    logic [63:0] addr;
    int length;
    int first_be;
    int last_be;
    int requester_id;
    int tag;
    int tc;
    int attr;
    int window;
    int epoch;
    longint stamp;
    int position;
    int serial;
    bit started;
    int end_cycle;
    int doom_cycle;
    int leave_cycle;
  } read_t;

  typedef struct {
    int length;
    int first_be;
    int last_be;
    int bytes;
    int remaining;
    int granules;
    bit last;
    logic [63:0] addr;
  } piece_t;

  read_t pending[$];
  read_t leaving[$];

  // Byte enables of DW k of a request, as the requester sent them
  function automatic int dw_enables(read_t r, int k);
    if (k == 0) return r.first_be;
    if (k == r.length - 1) return r.last_be;
    return 15;
  endfunction

  // Lowest and highest enabled byte of a run of DWs with the given enables
  function automatic void byte_span(int enables[$], output int low, output int high);
    low  = -1;
    high = -1;
    foreach (enables[k]) begin
      for (int b = 0; b < 4; b++) begin
        if (enables[k][b]) begin
          if (low < 0) low = 4 * k + b;
          high = 4 * k + b;
        end
      end
    end
  endfunction

  // Bytes of the request from its first enabled byte, or from the DW at its position, to
  // its last enabled byte
  function automatic int request_rest(read_t r, bit first);
    int enables[$];
    int low;
    int high;
    for (int k = 0; k < r.length; k++) enables.push_back(dw_enables(r, k));
    byte_span(enables, low, high);
    if (low < 0) return 1;
    if (first) return high - low + 1;
    return high - 4 * r.position + 1;
  endfunction

  function automatic piece_t expect_piece(read_t r, int mrrs_bytes);
    piece_t p;
    logic [63:0] start;
    int room;
    int enables[$];
    int low;
    int high;
    start = r.addr + 4 * r.position;
    room = (mrrs_bytes - int'(start % mrrs_bytes)) / 4;
    p.length = (r.length - r.position < room) ? r.length - r.position : room;
    p.last = (r.position + p.length == r.length);
    p.addr = start;
    p.first_be = dw_enables(r, r.position);
    p.last_be = (p.length == 1) ? 0 : dw_enables(r, r.position + p.length - 1);
    enables.push_back(p.first_be);
    for (int k = 1; k < p.length - 1; k++) enables.push_back(15);
    if (p.length > 1) enables.push_back(p.last_be);
    byte_span(enables, low, high);
    p.bytes = (low < 0) ? 1 : high - low + 1;
    p.remaining = request_rest(r, r.position == 0);
    p.granules = (int'(start % 256) + 4 * p.length + 255) / 256;
    return p;
  endfunction

  function automatic piece_t expect_dead(read_t r);
    piece_t p;
    int offset;
    offset = 0;
    if (r.position == 0) begin
      for (int b = 3; b >= 0; b--) if (r.first_be[b]) offset = b;
    end
    p.addr = r.addr + 4 * r.position + offset;
    p.length = r.length - r.position;
    p.first_be = dw_enables(r, r.position);
    p.last_be = (p.length == 1) ? 0 : r.last_be;
    p.bytes = 0;
    p.remaining = request_rest(r, r.position == 0);
    p.granules = 0;
    p.last = 1'b1;
    return p;
  endfunction

  // ------------------------------------------------------------------
  // Tracker stand-in: a tag FIFO per class, granules and ring slots, each freed some time
  // after use. It shows a long tag only while the splitter's registered enable is set, and
  // picks its class again only at an issue or when the class it shows runs dry.

  localparam int ShortTags = `IPN_TAGS_SHORT;
  localparam int ShortCap = (`IPN_PIECES_SHORT < `IPN_PIECES) ? `IPN_PIECES_SHORT : `IPN_PIECES;

  typedef struct {
    int tag;
    int granules;
    int free_cycle;
  } live_t;

  int short_fifo[$];
  int long_fifo[$];
  bit long_choice = 1'b0;
  bit show_long = 1'b0;
  live_t live[$];
  int granules_used = 0;
  int pieces_used = 0;
  int held_granules = 0;
  int held_pieces = 0;
  int held_tags = 0;
  int hold_left = 0;

  function automatic void tracker_reset();
    short_fifo.delete();
    long_fifo.delete();
    for (int t = 0; t < `IPN_TAGS; t++) begin
      if (t < ShortTags) short_fifo.push_back(t);
      else long_fifo.push_back(t);
    end
    long_choice = 1'b0;
    live.delete();
    granules_used = 0;
    pieces_used = 0;
  endfunction

  function automatic int free_granule_count();
    int free = `IPN_GRANULES - granules_used - held_granules;
    return (free < 0) ? 0 : free;
  endfunction

  function automatic int free_piece_count();
    int free = `IPN_PIECES - pieces_used - held_pieces;
    return (free < 0) ? 0 : free;
  endfunction

  function automatic int free_tag_count();
    int free = (show_long ? long_fifo.size() : short_fifo.size()) - held_tags;
    return (free < 0) ? 0 : free;
  endfunction

  function automatic int shown_tag();
    if (show_long) return (long_fifo.size() != 0) ? long_fifo[0] : 0;
    return (short_fifo.size() != 0) ? short_fifo[0] : 0;
  endfunction

  function automatic int live_pieces();
    return `IPN_PIECES - free_piece_count();
  endfunction

  // ------------------------------------------------------------------
  // Run state and coverage

  int cycle = 0;
  int errors = 0;
  int next_id = 0;
  int credits = 32;
  longint arrivals = 0;
  longint retires = 0;
  int current_serial = -1;
  int last_finished_serial = -1;

  int mrrs_history[];
  bit bme_history[];
  bit ext_history[];
  bit contain_history[];
  bit cpl_rst_history[];
  int offer_start = -1;
  bit offer_first = 1'b0;

  int reads_pushed = 0;
  int reads_released = 0;
  int reads_discarded = 0;
  int pieces_issued = 0;
  int dead_entries = 0;
  int dead_by_reset = 0;
  int dead_by_bme = 0;
  int dead_by_containment = 0;
  int ends_sent = 0;
  int end_drops = 0;
  int ends_mid_request = 0;
  int stale_ends = 0;
  int stamp_waits = 0;
  int tracker_waits = 0;
  int tag_waits = 0;
  int x_resets = 0;
  int x_resets_loaded = 0;
  int y_resets = 0;
  int contain_forced = 0;
  bit force_contain;
  int first_cycle_pushes = 0;
  int wide_addresses = 0;
  int full_reads = 0;
  int mrrs_seen[8];
  int zero_length_reads = 0;
  int single_be_seen[16];
  // Tracker entries checked, by the requester's tag bits T9 and T8
  int orig_tag_classes[4];
  int back_to_back = 0;
  int single_dw_rests = 0;
  bit last_issue = 1'b0;
  int short_issues = 0;
  int long_issues = 0;
  int ext_withdrawals = 0;
  int reoffers = 0;
  int cap_waits = 0;
  int ext_withdrawn_read = -1;
  int ext_withdrawn_position = -1;
  int last_shown_tag = 0;
  bit popped_last = 1'b0;

  bit force_single_rest = 1'b0;

  int x_reset_left = 0;
  int y_reset_left = 0;
  int bme_low_left = 0;
  int ext_low_left = 0;
  int contain_left = 0;
  int stamp_hold_left = 0;
  bit x_reset_last = 1'b0;
  bit y_reset_last = 1'b0;
  bit global_reset_last = 1'b1;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // ------------------------------------------------------------------
  // Stimulus

  function automatic void make_read();
    int length;
    int offset;
    int kind;
    logic [63:0] page;
    read_t r;

    kind = $urandom_range(9);
    if (kind < 3) length = $urandom_range(1, 4);
    else if (kind < 6) length = $urandom_range(5, 128);
    else if (kind < 8) length = $urandom_range(129, 1024);
    else length = ($urandom_range(1)) ? 1024 : 32 * $urandom_range(1, 32);

    // Offsets near MRRS boundaries are drawn often, and so are reads whose last DW is
    // the only one past a boundary
    if (length > 1 && $urandom_range(9) == 0) begin
      offset = 32 * $urandom_range(1, 32) - length + 1;
      if (offset < 0) offset = 32 - (length - 1) % 32;
    end else if ($urandom_range(3) == 0) begin
      offset = (32 * $urandom_range(0, 31) + $urandom_range(0, 2) - 1) & 10'h3FF;
    end else begin
      offset = $urandom_range(0, 1023);
    end
    if (offset + length > 1024) offset = 1024 - length;

    // A forced read ends with a single DW past a boundary of the MRRS now in force
    if (force_single_rest) begin
      int boundary_dws = 32 << cfg_mrrs;
      int boundary = boundary_dws * $urandom_range(1, 1024 / boundary_dws - 1);
      length = $urandom_range(2, (boundary_dws < 128) ? boundary_dws + 1 : 129);
      offset = boundary - length + 1;
    end

    if ($urandom_range(2) == 0) begin
      page = {$urandom(), $urandom()} & 64'hFFFF_FFFF_FFFF_F000;
      if (page[63:32] == 0) page[63] = 1'b1;
      wide_addresses++;
    end else begin
      page = {32'd0, $urandom() & 32'hFFFF_F000};
    end

    r.id = next_id++;
    r.addr = page + 4 * offset;
    r.length = length;
    if (length == 1) begin
      r.first_be = $urandom_range(15);
      r.last_be = 0;
      single_be_seen[r.first_be]++;
      if (r.first_be == 0) zero_length_reads++;
    end else begin
      r.first_be = $urandom_range(1, 15);
      r.last_be = $urandom_range(1, 15);
    end
    if (length == 1024) full_reads++;
    r.requester_id = $urandom_range(16'hFFFF);
    r.tag = $urandom_range(1023);
    r.tc = $urandom_range(7);
    r.attr = $urandom_range(7);
    r.window = $urandom_range(1);
    r.epoch = $urandom_range(1);
    r.stamp = arrivals;
    r.position = 0;
    r.serial = -1;
    r.started = 1'b0;
    r.end_cycle = -1;
    r.doom_cycle = -1;
    r.leave_cycle = -1;

    push_valid = 1'b1;
    push_addr = r.addr;
    push_length = length[9:0];
    push_first_be = r.first_be[3:0];
    push_last_be = r.last_be[3:0];
    push_requester_id = r.requester_id[15:0];
    push_tag = r.tag[9:0];
    push_tc = r.tc[2:0];
    push_attr = r.attr[2:0];
    push_stamp = r.stamp[7:0];
    push_window = r.window[0];
    push_epoch = r.epoch[0];
    pending.push_back(r);
    credits--;
    reads_pushed++;
  endfunction

  // ------------------------------------------------------------------
  // Checks of one alloc

  function automatic bit kill_recent();
    return !cpl_rst_history[cycle] || !cpl_rst_history[cycle-1] || contain_history[cycle-1] ||
        !bme_history[cycle-1];
  endfunction

  task automatic check_alloc();
    read_t r;
    piece_t p;
    int mrrs_bytes;
    int mrrs_used;

    if (pending.size() == 0) begin
      fail("ring entry without a queued read");
      return;
    end
    r = pending[0];

    if (!r.started) begin
      if (alloc_serial == current_serial) fail("new request reuses the serial of the last one");
      r.serial = alloc_serial;
      r.started = 1'b1;
      current_serial = alloc_serial;
    end else if (alloc_serial != r.serial) begin
      fail($sformatf("serial %0d in the middle of request %0d (serial %0d)", alloc_serial, r.id,
                     r.serial));
    end

    if (alloc_dead) begin
      p = expect_dead(r);
      dead_entries++;
      if (contain_history[cycle-1] || (r.doom_cycle >= 0 && contain_history[r.doom_cycle-1])) begin
        dead_by_containment++;
      end else if (r.doom_cycle >= 0 || !cpl_rst_history[cycle]) begin
        dead_by_reset++;
      end else if (!bme_history[cycle-1]) begin
        dead_by_bme++;
      end else begin
        fail($sformatf("dead entry for read %0d without a reason", r.id));
      end
      if (r.end_cycle >= 0 && r.end_cycle < cycle) fail("dead entry after the read ended");
    end else begin
      // A piece is cut with the MRRS of two or three cycles before its offer
      mrrs_used = mrrs_history[offer_start-2];
      mrrs_bytes = 128 << ((mrrs_used > 5) ? 5 : mrrs_used);
      p = expect_piece(r, mrrs_bytes);
      if (p.length[9:0] != piece_length && mrrs_history[offer_start-3] != mrrs_used) begin
        mrrs_used = mrrs_history[offer_start-3];
        mrrs_bytes = 128 << ((mrrs_used > 5) ? 5 : mrrs_used);
        p = expect_piece(r, mrrs_bytes);
      end
      pieces_issued++;
      mrrs_seen[mrrs_used]++;
      if (r.position == 0 && retires < r.stamp) begin
        fail($sformatf("read %0d passes posted writes: stamp %0d, retired %0d", r.id, r.stamp,
                       retires));
      end
      // A piece on offer is held through an end, a completer reset or containment, but
      // it is withdrawn as soon as Bus Master Enable clears
      if (r.doom_cycle >= 0 && offer_start >= r.doom_cycle) begin
        fail($sformatf("piece of read %0d offered in cycle %0d, doomed in cycle %0d", r.id,
                       offer_start, r.doom_cycle));
      end
      if (r.end_cycle >= 0 && offer_start > r.end_cycle) begin
        fail($sformatf("piece of read %0d offered after the read ended", r.id));
      end
      if (!bme_history[offer_start-1] || !bme_history[cycle-1]) begin
        fail("piece offered or issued with Bus Master Enable clear");
      end
      if (!cpl_rst_history[offer_start] || !cpl_rst_history[offer_start-1]) begin
        fail("piece offered in or just after a completer reset");
      end
      if (piece_addr != p.addr || piece_length != p.length[9:0] ||
          piece_first_be != p.first_be[3:0] || piece_last_be != p.last_be[3:0] ||
          piece_tc != r.tc[2:0] || piece_attr != r.attr[2:0]) begin
        fail($sformatf(
             "read %0d piece: got %h len %0d be %h/%h, expected %h len %0d be %h/%h (MRRS %0d)",
             r.id, piece_addr, piece_length, piece_first_be, piece_last_be, p.addr, p.length,
             p.first_be, p.last_be, mrrs_bytes));
      end
      if (free_tag_count() == 0 || piece_tag != shown_tag()) fail("piece tag not the free one");
      // Tag class and live cap of the Extended Tag Field Enable a cycle before the issue
      if (!ext_history[cycle-1] && (piece_tag >= ShortTags || live_pieces() >= ShortCap)) begin
        fail($sformatf("piece issued with tag %0d and %0d pieces live, enable clear", piece_tag,
                       live_pieces()));
      end
      if (piece_tag < ShortTags) short_issues++;
      else long_issues++;
      if (ext_withdrawn_read == r.id && ext_withdrawn_position == r.position) begin
        reoffers++;
        ext_withdrawn_read = -1;
      end
      if (p.granules > free_granule_count() || free_piece_count() == 0) begin
        fail("piece issued without tracker room");
      end
    end

    if (alloc_addr != p.addr || alloc_length != p.length[9:0] ||
        alloc_first_be != p.first_be[3:0] || alloc_last_be != p.last_be[3:0] ||
        alloc_bytes != p.bytes[12:0] || alloc_remaining != p.remaining[12:0] ||
        alloc_granules != p.granules[4:0] || alloc_first != (r.position == 0)) begin
      fail($sformatf(
           "read %0d entry (dead %0d): addr %h len %0d be %h/%h bytes %0d rest %0d gran %0d first %0d, expected %h %0d %h/%h %0d %0d %0d %0d",
           r.id, alloc_dead, alloc_addr, alloc_length, alloc_first_be, alloc_last_be,
           alloc_bytes, alloc_remaining, alloc_granules, alloc_first, p.addr, p.length,
           p.first_be, p.last_be, p.bytes, p.remaining, p.granules, r.position == 0));
    end
    orig_tag_classes[r.tag >> 8]++;
    if (alloc_requester_id != r.requester_id[15:0] || alloc_orig_tag != r.tag[9:0] ||
        alloc_tc != r.tc[2:0] || alloc_attr != r.attr[2:0] || alloc_window != r.window[0] ||
        alloc_epoch != r.epoch[0]) begin
      fail($sformatf("read %0d entry carries wrong request fields", r.id));
    end

    // The request leaves with its last piece, with a dead entry, or with a piece
    // already on offer when it was ended
    if (alloc_last != (p.last || (r.end_cycle >= 0 && r.end_cycle < cycle))) begin
      fail($sformatf("read %0d: last flag %0d, expected %0d", r.id, alloc_last, p.last));
    end
    if (alloc_last && !p.last && !alloc_dead) ends_mid_request++;
    if (!alloc_dead) r.position += p.length;
    pending[0] = r;

    // Tracker bookkeeping
    if (alloc_dead) begin
      live.push_back('{tag: -1, granules: 0, free_cycle: cycle + $urandom_range(1, 20)});
      pieces_used++;
    end else begin
      live.push_back('{tag: show_long ? long_fifo.pop_front() : short_fifo.pop_front(),
                       granules: p.granules,
                       free_cycle: cycle + $urandom_range(1, knob_tight ? 400 : 120)});
      pieces_used++;
      granules_used += p.granules;
    end

    if (alloc_last) begin
      r.leave_cycle = cycle;
      leaving.push_back(r);
      void'(pending.pop_front());
      last_finished_serial = r.serial;
    end
  endtask

  // ------------------------------------------------------------------
  // Main loop

  initial begin
    bit piece_held_last;

    void'($value$plusargs("reads=%d", reads_wanted));
    void'($value$plusargs("ready=%d", ready_mode));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    knob_stamps = $test$plusargs("stamps");
    knob_tight = $test$plusargs("tight");
    knob_mrrs_change = $test$plusargs("mrrs_change");
    knob_completer_reset = $test$plusargs("completer_reset");
    knob_bus_master = $test$plusargs("bus_master");
    knob_containment = $test$plusargs("containment");
    knob_end = $test$plusargs("end");
    knob_requester_reset = $test$plusargs("requester_reset");
    knob_ext_tag = $test$plusargs("ext_tag");
    if ($test$plusargs("all")) begin
      knob_stamps = 1;
      knob_tight = 1;
      knob_mrrs_change = 1;
      knob_completer_reset = 1;
      knob_bus_master = 1;
      knob_containment = 1;
      knob_end = 1;
      knob_requester_reset = 1;
      knob_ext_tag = 1;
    end

    mrrs_history = new[max_cycles + 8];
    bme_history = new[max_cycles + 8];
    ext_history = new[max_cycles + 8];
    contain_history = new[max_cycles + 8];
    cpl_rst_history = new[max_cycles + 8];
    for (int c = 0; c < 4; c++) begin
      mrrs_history[c] = 0;
      bme_history[c] = 1;
      ext_history[c] = 1;
      contain_history[c] = 0;
      cpl_rst_history[c] = 0;
    end
    // Early ends need requests of several pieces, so they start with a small MRRS
    cfg_mrrs = knob_end ? $urandom_range(2) : $urandom_range(5);
    tracker_reset();
    piece_held_last = 1'b0;

    // Global reset
    repeat (4) @(negedge clk);
    cycle = 4;
    rst_n = 1'b1;

    while (cycle < max_cycles) begin
      @(negedge clk);
      cycle++;

      // Inputs that are not handshakes
      push_valid = 1'b0;
      end_valid = 1'b0;

      if (knob_mrrs_change ? ($urandom_range(199) == 0) : ($urandom_range(9999) == 0)) begin
        cfg_mrrs = (cfg_mrrs + $urandom_range(1, 2)) % 8;
      end

      // Halfway, a run whose draws gave no Bus Master Enable drop on a single-DW rest gets
      // one. Reads stay within a 4 KB page, so the MRRS must be smaller than that.
      force_single_rest = knob_bus_master && single_dw_rests == 0 &&
          reads_pushed > reads_wanted / 2;
      if (force_single_rest && cfg_mrrs > 4) cfg_mrrs = $urandom_range(4);

      if (bme_low_left > 0) begin
        bme_low_left--;
      end else if (knob_bus_master && $urandom_range(2999) == 0) begin
        bme_low_left = $urandom_range(1, 40);
      end else if (knob_bus_master && pending.size() != 0 &&
                   (force_single_rest || $urandom_range(3) == 0) &&
                   pending[0].length - pending[0].position -
                   expect_piece(pending[0], 128 << ((cfg_mrrs > 5) ? 5 : cfg_mrrs)).length == 1)
          begin
        // the rest of a request is a single DW past an MRRS boundary
        bme_low_left = $urandom_range(1, 4);
        single_dw_rests++;
      end
      cfg_bme = (bme_low_left == 0);

      // Extended Tag Field Enable: short drops that meet a piece held at the arbiter, and
      // long ones that meet more pieces live than the short class allows
      if (ext_low_left > 0) begin
        ext_low_left--;
      end else if (knob_ext_tag && $urandom_range(399) == 0) begin
        ext_low_left = $urandom_range(0, 1) ? $urandom_range(1, 3) : $urandom_range(20, 400);
      end else if (knob_ext_tag && piece_held_last && last_shown_tag >= ShortTags &&
                   $urandom_range(29) == 0) begin
        ext_low_left = $urandom_range(1, 3);
      end
      cfg_ext_tag = (ext_low_left == 0);

      // Containment is forced at three quarters when the draws gave no dead entry by it yet,
      // away from the forced reset, so that every random stream meets that case too
      force_contain = dead_by_containment == 0 && contain_forced == 0 &&
          reads_pushed > (3 * reads_wanted) / 4;
      if (contain_left > 0) begin
        contain_left--;
      end else if (knob_containment && pending.size() > 1 &&
                   ($urandom_range(1999) == 0 || force_contain)) begin
        if (force_contain) contain_forced++;
        contain_left = $urandom_range(1, 30);
      end
      containment = (contain_left != 0);

      // A reset is forced halfway when the draws gave none, so that every random stream
      // meets the dead entries the test asks for
      if (y_reset_left > 0) begin
        y_reset_left--;
      end else if (knob_completer_reset && pending.size() > 1 &&
                   ($urandom_range(1999) == 0 ||
                    (y_resets == 0 && reads_pushed > reads_wanted / 2))) begin
        y_reset_left = $urandom_range(1, 8);
        y_resets++;
      end
      y_port_rst_n = (y_reset_left == 0);

      if (x_reset_left > 0) begin
        x_reset_left--;
      end else if (knob_requester_reset && pending.size() > 1 && $urandom_range(1999) == 0) begin
        x_reset_left = $urandom_range(1, 8);
        x_resets++;
        if (pending.size() > 1) x_resets_loaded++;
      end
      x_port_rst_n = (x_reset_left == 0);

      mrrs_history[cycle] = cfg_mrrs;
      bme_history[cycle] = cfg_bme;
      ext_history[cycle] = cfg_ext_tag;
      contain_history[cycle] = containment;
      cpl_rst_history[cycle] = rst_n && y_port_rst_n;

      // Posted traffic of the requester port: arrivals, and retirement behind them
      if (knob_stamps && $urandom_range(2) == 0 && arrivals - retires < 64) arrivals++;
      if (stamp_hold_left > 0) begin
        stamp_hold_left--;
      end else if (knob_stamps && $urandom_range(499) == 0) begin
        stamp_hold_left = $urandom_range(20, 300);
      end
      if (stamp_hold_left == 0 && retires < arrivals && $urandom_range(3) != 0) retires++;
      fwd_arrival_count = arrivals[7:0];
      fwd_retire_count = retires[7:0];

      // Tracker stand-in: frees, holds, then its registered outputs
      for (int k = live.size() - 1; k >= 0; k--) begin
        if (live[k].free_cycle <= cycle) begin
          if (live[k].tag >= ShortTags) long_fifo.push_back(live[k].tag);
          else if (live[k].tag >= 0) short_fifo.push_back(live[k].tag);
          granules_used -= live[k].granules;
          pieces_used--;
          live.delete(k);
        end
      end
      // A real tracker never takes back what it shows, so a hold only starts while no
      // piece is on offer
      if (hold_left > 0) begin
        hold_left--;
      end else if (!piece_held_last) begin
        held_granules = 0;
        held_pieces = 0;
        held_tags = 0;
        if (knob_tight && $urandom_range(99) == 0) begin
          hold_left = $urandom_range(10, 200);
          case ($urandom_range(2))
            0: held_granules = $urandom_range(100, 128);
            1: held_pieces = $urandom_range(120, 128);
            default: held_tags = $urandom_range(240, 256);
          endcase
        end
      end
      // The class is picked again at an issue or when it runs dry, never under a held piece,
      // and a clear enable shows the short class from the cycle the splitter registers it
      if (!alloc_ext_tag) begin
        long_choice = 1'b0;
      end else if (popped_last ||
                   (!piece_held_last && (long_choice ? long_fifo.size() : short_fifo.size()) == 0)) begin
        long_choice = (long_fifo.size() != 0) && ($urandom_range(3) != 0);
      end
      show_long = alloc_ext_tag && long_choice;
      alloc_tag_valid = free_tag_count() != 0;
      alloc_tag = shown_tag();
      free_granules = free_granule_count();
      free_pieces = free_piece_count();
      short_room = live_pieces() < ShortCap;

      // Egress ready
      case (ready_mode)
        0: piece_ready = 1'b1;
        1: piece_ready = $urandom_range(1);
        default: piece_ready = ($urandom_range(7) == 0);
      endcase

      // Early end of the request in progress, or of one already finished
      if (knob_end && pending.size() != 0 && pending[0].started && pending[0].end_cycle < 0 &&
          $urandom_range(19) == 0) begin
        end_valid = 1'b1;
        end_serial = pending[0].serial[7:0];
        pending[0].end_cycle = cycle;
        ends_sent++;
      end else if (knob_end && last_finished_serial >= 0 && $urandom_range(199) == 0 &&
                   (pending.size() == 0 || pending[0].serial != last_finished_serial)) begin
        end_valid = 1'b1;
        end_serial = last_finished_serial[7:0];
        stale_ends++;
      end

      // New reads, and one in the first cycle after every reset
      if (req_rst_n && credits > 0 && reads_pushed < reads_wanted &&
          ((x_reset_last || global_reset_last || y_reset_last) || $urandom_range(3) == 0)) begin
        if (x_reset_last || global_reset_last || y_reset_last) first_cycle_pushes++;
        make_read();
      end

      #1;

      if (cycle >= trace_from && cycle <= trace_to) begin
        $display(
            "%0d: x %0d y %0d bme %0d cont %0d | push %0d st %0d | A %0d R %0d | O %0d off %0d first %0d ok %0d st %0d ser %0d doom %0d | pv %0d pr %0d av %0d dead %0d last %0d a %h len %0d | rel %0d end %0d/%0d | pend %0d id %0d pos %0d",
            cycle, req_rst_n, cpl_rst_n, cfg_bme, containment, push_valid, push_stamp, arrivals,
            retires, u_splitter.offer_valid_reg, u_splitter.offered_reg, u_splitter.first_reg,
            u_splitter.stamp_ok_reg, u_splitter.stamp_reg, u_splitter.serial_reg,
            u_splitter.doomed_reg, piece_valid, piece_ready, alloc_valid, alloc_dead, alloc_last,
            alloc_addr, alloc_length, np_release_valid, end_valid, end_serial, pending.size(),
            (pending.size() != 0) ? pending[0].id : -1,
            (pending.size() != 0) ? pending[0].position : -1);
      end

      // Credit releases, one cycle after the read left
      if (np_release_valid) begin
        if (!req_rst_n) fail("release during the requester reset");
        if (leaving.size() != 0) begin
          if (leaving[0].leave_cycle != cycle - 1) fail("release not in the cycle after the leave");
          void'(leaving.pop_front());
        end else if (pending.size() != 0 && pending[0].end_cycle >= 0) begin
          end_drops++;
          if (pending[0].position > 0 && pending[0].position < pending[0].length) ends_mid_request++;
          last_finished_serial = pending[0].serial;
          void'(pending.pop_front());
        end else begin
          fail("release without a read that left");
        end
        reads_released++;
        credits++;
      end
      while (leaving.size() != 0 && leaving[0].leave_cycle < cycle - 1) begin
        if (req_rst_n) fail($sformatf("read %0d left without a release", leaving[0].id));
        void'(leaving.pop_front());
      end

      // A completer reset or containment dooms the reads present
      if (!cpl_rst_history[cycle-1] || contain_history[cycle-1]) begin
        for (int k = 0; k < pending.size(); k++) begin
          if (pending[k].doom_cycle < 0 && !(push_valid && k == pending.size() - 1)) begin
            pending[k].doom_cycle = cycle;
          end
        end
      end

      // Status outputs
      begin
        bit busy[2];
        int present;
        busy[0] = 0;
        busy[1] = 0;
        present = pending.size() - (push_valid ? 1 : 0);
        for (int k = 0; k < present; k++) busy[pending[k].window] = 1;
        if (req_rst_n && !global_reset_last && !x_reset_last) begin
          if (queue_empty != (present == 0)) fail("queue_empty differs from the reads queued");
          if (queue_window_busy != {busy[1], busy[0]}) fail("queue_window_busy differs");
        end
      end

      // Ring entries
      if (piece_valid && !piece_held_last) begin
        offer_start = cycle;
        if (pending.size() != 0 && pending[0].position == 0 && retires < pending[0].stamp) begin
          fail("read offered before its stamp allows it");
        end
      end
      if (!req_rst_n && (piece_valid || alloc_valid)) fail("activity in the requester reset");
      if (req_rst_n && alloc_valid) begin
        check_alloc();
        if (!alloc_dead && last_issue) back_to_back++;
      end
      last_issue = alloc_valid && !alloc_dead;

      // A held piece is withdrawn as the enable clears when its tag is long or the live
      // pieces are at the short cap, is kept otherwise, and comes back at the same position
      if (piece_held_last && req_rst_n && cpl_rst_n && bme_history[cycle-1] &&
          cpl_rst_history[cycle-1] && u_splitter.offer_valid_reg) begin
        bit keep;
        keep = ext_history[cycle-1] || (last_shown_tag < ShortTags && short_room);
        if (piece_valid != keep) begin
          fail($sformatf("held piece %s with the enable %0d, tag %0d, %0d pieces live",
                         piece_valid ? "kept" : "withdrawn", ext_history[cycle-1], last_shown_tag,
                         live_pieces()));
        end
        if (!keep && pending.size() != 0) begin
          ext_withdrawals++;
          ext_withdrawn_read = pending[0].id;
          ext_withdrawn_position = pending[0].position;
        end
      end
      if (piece_valid && !ext_history[cycle-1] && piece_tag >= ShortTags) begin
        fail($sformatf("piece offered with tag %0d while the enable is clear", piece_tag));
      end
      if (u_splitter.offer_valid_reg && !u_splitter.offered_reg && !piece_valid &&
          u_splitter.stamp_ok_reg && cfg_bme && alloc_tag_valid && free_pieces != 0 &&
          !short_room && !ext_history[cycle-1] && free_granules >= alloc_granules) begin
        cap_waits++;
      end

      // Waits worth counting
      if (pending.size() != 0 && pending[0].position == 0 && retires < pending[0].stamp) begin
        stamp_waits++;
      end
      if (u_splitter.offer_valid_reg && !piece_valid && u_splitter.stamp_ok_reg && cfg_bme) begin
        if (!alloc_tag_valid) tag_waits++;
        else if (free_granules < alloc_granules || free_pieces == 0) tracker_waits++;
      end

      // A requester reset discards everything
      if (!req_rst_n) begin
        reads_discarded += pending.size() + leaving.size();
        pending.delete();
        leaving.delete();
        credits = 32;
      end

      piece_held_last = piece_valid && !piece_ready;
      popped_last = alloc_valid && !alloc_dead;
      last_shown_tag = alloc_tag;
      x_reset_last = !x_port_rst_n;
      y_reset_last = !y_port_rst_n;
      global_reset_last = 1'b0;

      // Done when every read has been pushed and has left
      if (reads_pushed >= reads_wanted && pending.size() == 0 && leaving.size() == 0 &&
          x_reset_left == 0 && y_reset_left == 0 && contain_left == 0 && bme_low_left == 0) begin
        repeat (4) @(negedge clk);
        if (!queue_empty || piece_valid || alloc_valid || np_release_valid) begin
          fail("activity after every read left");
        end
        break;
      end
    end

    if (cycle >= max_cycles) fail($sformatf("%0d reads still queued at the end", pending.size()));

    // Every scenario the knobs ask for must have happened
    if (pieces_issued < reads_wanted / 2) fail("too few pieces issued");
    if (back_to_back == 0) fail("no back-to-back pieces");
    if (wide_addresses == 0 || full_reads == 0 || zero_length_reads == 0) fail("read shapes missing");
    for (int be = 0; be < 16; be++) if (single_be_seen[be] == 0) fail($sformatf("BE %h never sent", be));
    if (knob_mrrs_change) begin
      for (int m = 0; m < 6; m++) if (mrrs_seen[m] == 0) fail($sformatf("MRRS %0d never used", m));
    end
    if (knob_stamps && stamp_waits == 0) fail("no read waited for its stamp");
    foreach (orig_tag_classes[high]) begin
      if (orig_tag_classes[high] == 0) fail($sformatf("no entry with T9 and T8 of %0d", high));
    end
    if (knob_tight && (tracker_waits == 0 || tag_waits == 0)) fail("the tracker never ran out");
    if (knob_completer_reset && (y_resets == 0 || dead_by_reset == 0)) fail("no dead entry by reset");
    if (knob_bus_master && (dead_by_bme == 0 || single_dw_rests == 0)) begin
      fail("no dead entry by Bus Master Enable");
    end
    if (knob_containment && dead_by_containment == 0) fail("no dead entry by containment");
    if (knob_end && (ends_sent == 0 || ends_mid_request == 0 || stale_ends == 0)) begin
      fail("early ends missing");
    end
    if (knob_requester_reset && x_resets_loaded == 0) fail("no requester reset with reads queued");
    // A piece is held at the arbiter only when ready can be low
    if (knob_ext_tag && (short_issues == 0 || long_issues == 0 || cap_waits == 0 ||
                         (ready_mode != 0 && (ext_withdrawals == 0 || reoffers == 0)))) begin
      fail("Extended Tag Field Enable cases missing");
    end
    if (first_cycle_pushes == 0) fail("no push in the first cycle after a reset");
    if (reads_released + reads_discarded != reads_pushed) begin
      fail($sformatf("%0d reads pushed, %0d released, %0d discarded", reads_pushed,
                     reads_released, reads_discarded));
    end

    $display("reads %0d (released %0d, discarded %0d), pieces %0d, back to back %0d, cycles %0d",
             reads_pushed, reads_released, reads_discarded, pieces_issued, back_to_back, cycle);
    $display("dead %0d (reset %0d, bme %0d, containment %0d), ends %0d (dropped %0d, mid %0d, stale %0d)",
             dead_entries, dead_by_reset, dead_by_bme, dead_by_containment, ends_sent, end_drops,
             ends_mid_request, stale_ends);
    $display("Bus Master Enable drops on a single-DW rest %0d", single_dw_rests);
    $display("entries by T9 and T8: %0d, %0d, %0d, %0d", orig_tag_classes[0],
             orig_tag_classes[1], orig_tag_classes[2], orig_tag_classes[3]);
    $display("tags short %0d, long %0d; withdrawn by the enable %0d, offered again %0d, cap waits %0d",
             short_issues, long_issues, ext_withdrawals, reoffers, cap_waits);
    $display("waits: stamp %0d, tracker %0d, tag %0d; resets X %0d (%0d loaded), Y %0d; MRRS %p",
             stamp_waits, tracker_waits, tag_waits, x_resets, x_resets_loaded, y_resets,
             mrrs_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("splitter test failed");
    end
    $finish;
  end

endmodule
