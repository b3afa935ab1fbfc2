// Tracker of one read path: the ring of live pieces with their granules and tags.
// Pieces enter at the tail in issue order and leave at the head once the return engine
// has finished them and the builder has read their rows. The fields that intake and the
// timeout read live in flops, the fields only the return engine and the timeout event
// need live in two RAMs, the one of issued pieces inside the timeout walker.

`include "ipn_defs.vh"

module ipn_tracker (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire cpl_rst_n,
    input wire containment,

    input wire [`IPN_US_W-1:0] time_us,
    input wire [`IPN_US_W-1:0] cpl_timeout_us,
    input wire [   `IPN_BUS_W-1:0] cpl_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cpl_cfg_device,

    // Splitter
    output wire                                 alloc_tag_valid,
    output wire [               `IPN_TAG_W-1:0] alloc_tag,
    output wire [             `IPN_GRANULE_W:0] free_granules,
    output wire [               `IPN_PIECE_W:0] free_pieces,
    output wire                                 short_room,
    input  wire                                 alloc_ext_tag,
    input  wire                                 alloc_valid,
    input  wire                                 alloc_dead,
    input  wire [              `IPN_ADDR_W-1:0] alloc_addr,
    input  wire [               `IPN_LEN_W-1:0] alloc_length,
    input  wire [                `IPN_BE_W-1:0] alloc_first_be,
    input  wire [                `IPN_BE_W-1:0] alloc_last_be,
    input  wire [         `IPN_REQ_BYTES_W-1:0] alloc_bytes,
    input  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    input  wire [         `IPN_REQ_BYTES_W-1:0] alloc_remaining,
    input  wire                                 alloc_first,
    input  wire                                 alloc_last,
    input  wire [        `IPN_REQ_SERIAL_W-1:0] alloc_serial,
    input  wire [               `IPN_RID_W-1:0] alloc_requester_id,
    input  wire [               `IPN_TAG_W-1:0] alloc_orig_tag,
    input  wire [                `IPN_TC_W-1:0] alloc_tc,
    input  wire [              `IPN_ATTR_W-1:0] alloc_attr,
    input  wire                                 alloc_window,
    input  wire                                 alloc_epoch,
    output wire                                 end_valid,
    output wire [        `IPN_REQ_SERIAL_W-1:0] end_serial,

    // Completions of port Y
    input wire                   cpl_beat_valid,
    input wire                   cpl_beat_sop,
    input wire                   cpl_beat_eop,
    input wire [`IPN_DATA_W-1:0] cpl_beat_data,
    input wire                   cpl_valid,
    input wire [ `IPN_HDR_W-1:0] cpl_header,
    input wire                   cpl_poisoned,
    input wire                   cpl_malformed,
    input wire [ `IPN_SEQ_W-1:0] cpl_stamp,

    // Builder's read of the buffer
    input  wire                       cbuf_rd_en,
    input  wire [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row,
    output wire [    `IPN_DATA_W-1:0] cbuf_rd_data,

    // Snapshot of the return engine's piece, one cycle old
    output wire                         head_sync,
    output wire                         head_present,
    output wire [   `IPN_GRANULE_W-1:0] head_granule,
    output wire [`IPN_GRANULE_DW_W-1:0] head_addr_dw,
    output wire [                  1:0] head_first_byte,
    output wire [         `IPN_LEN_W:0] head_length,
    output wire [ `IPN_REQ_BYTES_W-1:0] head_bytes,
    output wire [ `IPN_REQ_BYTES_W-1:0] head_received,
    output wire                         head_waiting,
    output wire                         head_complete,
    output wire                         head_tag_held,
    output wire [                  1:0] head_status,
    output wire                         head_ended,
    output wire [                  1:0] head_request_status,
    output wire                         head_orphan,
    output wire [`IPN_REQ_SERIAL_W-1:0] head_serial,
    output wire [       `IPN_SEQ_W-1:0] head_stamp,
    output wire                         head_poison,
    output wire [ `IPN_PIECE_ROW_W-1:0] head_poison_lo,
    output wire [ `IPN_PIECE_ROW_W-1:0] head_poison_hi,
    output wire [       `IPN_RID_W-1:0] head_requester_id,
    output wire [       `IPN_TAG_W-1:0] head_orig_tag,
    output wire [        `IPN_TC_W-1:0] head_tc,
    output wire [      `IPN_ATTR_W-1:0] head_attr,
    output wire [ `IPN_REQ_BYTES_W-1:0] head_remaining,
    output wire                         head_first,
    output wire                         head_last,
    output wire                         head_dead,
    output wire                         head_epoch,
    input  wire                         close_valid,
    input  wire [`IPN_RCPL_COUNT_W-1:0] close_mark,
    input  wire [`IPN_RCPL_COUNT_W-1:0] sent_count,

    output wire                       ev_cpl_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_cpl_reason,
    output wire [     `IPN_HDR_W-1:0] ev_cpl_header,
    output wire                       ev_cpl_epoch,
    output wire                       ev_timeout_valid,
    output wire [     `IPN_HDR_W-1:0] ev_timeout_header,
    output wire                       ev_timeout_epoch,

    output wire [`IPN_WINDOWS-1:0] piece_window_busy,
    output wire                    ring_empty
);

  localparam integer Pieces = `IPN_PIECES;
  localparam integer IndexW = `IPN_PIECE_W;
  localparam integer BytesW = `IPN_REQ_BYTES_W;
  localparam integer ReturnW = `IPN_RID_W + `IPN_TAG_W + `IPN_TC_W + `IPN_ATTR_W + BytesW +
      `IPN_REQ_SERIAL_W + 4;
  localparam integer RowW = `IPN_PIECE_ROW_W;

  wire flush = containment | ~cpl_rst_n;

  // Ring pointers, one wrap bit above the index
  wire [IndexW:0] tail_ptr;
  wire [IndexW:0] return_ptr;
  wire [IndexW:0] retire_ptr;
  wire [`IPN_GRANULE_W-1:0] gran_tail;
  wire [IndexW-1:0] tail_index = tail_ptr[IndexW-1:0];
  wire [IndexW-1:0] return_index = return_ptr[IndexW-1:0];
  wire [IndexW-1:0] retire_index = retire_ptr[IndexW-1:0];
  wire [IndexW-1:0] retire_index_next = retire_index + 1'b1;
  wire retire;

  // Tag map
  reg [`IPN_TAGS-1:0] map_valid_reg;
  reg [IndexW-1:0] map_piece_reg[0:`IPN_TAGS-1];
  reg lookup_hit_reg;
  reg [IndexW-1:0] lookup_piece_reg;

  // Intake
  wire lookup_valid;
  wire [`IPN_TAG_W-1:0] lookup_tag;
  wire [IndexW-1:0] read_index;
  wire [IndexW-1:0] insert_piece;
  wire commit_valid;
  // Live check of the commit, which the intake keeps per context, seen by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire commit_live;
  /* verilator lint_on UNUSEDSIGNAL */
  wire commit_pass;
  wire [IndexW-1:0] commit_piece;
  wire [Pieces-1:0] commit_onehot;
  wire [`IPN_TAG_W-1:0] commit_tag;
  wire commit_data;
  wire [`IPN_CPL_STATUS_W-1:0] commit_status;
  wire commit_complete;
  wire [BytesW-1:0] commit_received;
  wire [`IPN_SEQ_W-1:0] commit_stamp;
  wire commit_poison;
  wire [RowW-1:0] commit_row_lo;
  wire [RowW-1:0] commit_row_hi;
  wire walk_intake_busy;
  wire [Pieces-1:0] ended_pieces;
  wire even_wr_en;
  wire [`IPN_CBUF_ROW_W-2:0] even_wr_addr;
  wire [`IPN_DATA_W-1:0] even_wr_data;
  wire odd_wr_en;
  wire [`IPN_CBUF_ROW_W-2:0] odd_wr_addr;
  wire [`IPN_DATA_W-1:0] odd_wr_data;

  // Piece table
  wire table_commit_tag_held;
  wire [`IPN_TAG_W-1:0] table_commit_tag;
  wire table_commit_orphan;
  wire table_commit_ended;
  wire table_commit_epoch;
  wire walk_tag_held;
  wire walk_waiting;
  wire [`IPN_US_W-1:0] walk_issue_time;
  wire [`IPN_TAG_W-1:0] walk_tag;
  wire walk_ended;
  wire walk_flush;
  wire read_waiting;
  wire [`IPN_GRANULE_W-1:0] read_granule;
  wire [`IPN_GRANULE_DW_W-1:0] read_addr_dw;
  wire [1:0] read_first_byte;
  wire [`IPN_LEN_W:0] read_length;
  wire [BytesW-1:0] read_bytes;
  wire [BytesW-1:0] read_received;
  wire insert_waiting;
  wire [`IPN_TAG_W-1:0] insert_tag;
  wire retire_tag_held;
  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] retire_next_granules;
  wire [`IPN_RCPL_COUNT_W-1:0] retire_next_mark;
  wire [Pieces-1:0] flush_pieces;

  wire commit_matched = table_commit_tag_held & (table_commit_tag == commit_tag);
  wire commit_ok = commit_valid & commit_pass;
  // Commit writes by the intake's one-hot copy of the head piece
  wire [Pieces-1:0] commit_hits = commit_onehot & {Pieces{commit_ok}};
  wire commit_end_data = commit_ok & commit_data & commit_complete;
  wire commit_failure = commit_ok & ~commit_data;
  wire commit_free = commit_end_data | commit_failure;

  // Tag pool occupancy, seen by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`IPN_TAG_W:0] free_tag_count;
  wire [`IPN_TAG_W:0] quarantine_tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A completion wins over its timeout from the cycle its start beat reaches intake
  wire walk_busy;

  // Timeout walker, whose pointer only the checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IndexW:0] walk_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IndexW-1:0] walk_index;
  wire walk_timeout;
  wire walk_release;
  wire quarantine_valid;
  wire [`IPN_TAG_W-1:0] quarantine_tag;

  // End marks of requests
  wire alloc_piece = alloc_valid & ~alloc_dead;
  wire alloc_inherits;
  wire [1:0] alloc_status;
  wire mark_valid;
  wire mark_first;
  wire [`IPN_REQ_SERIAL_W-1:0] mark_serial;
  wire [1:0] mark_status;
  wire [`IPN_REQ_SERIAL_W-1:0] commit_serial;
  // The walker's serial comes with the issued piece from the timeout's RAM
  wire [`IPN_REQ_SERIAL_W-1:0] walk_serial;

  ipn_end_marks u_end_marks (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_dead    (alloc_dead),
      .alloc_first   (alloc_first),
      .alloc_serial  (alloc_serial),
      .alloc_inherits(alloc_inherits),
      .alloc_status  (alloc_status),
      .commit_failure(commit_failure),
      .commit_status (commit_status),
      .commit_serial (commit_serial),
      .commit_ended  (table_commit_ended),
      .walk_timeout  (walk_timeout),
      .walk_serial   (walk_serial),
      .walk_ended    (walk_ended),
      .mark_valid    (mark_valid),
      .mark_first    (mark_first),
      .mark_serial   (mark_serial),
      .mark_status   (mark_status),
      .end_valid     (end_valid),
      .end_serial    (end_serial)
  );

  // Ring space: pointers, free counts and the retire decision
  ipn_ring_space u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_piece         (alloc_piece),
      .alloc_granules      (alloc_granules),
      .close_valid         (close_valid),
      .close_mark          (close_mark),
      .sent_count          (sent_count),
      .retire_tag_held     (retire_tag_held),
      .retire_next_granules(retire_next_granules),
      .retire_next_mark    (retire_next_mark),
      .tail_ptr            (tail_ptr),
      .return_ptr          (return_ptr),
      .retire_ptr          (retire_ptr),
      .gran_tail           (gran_tail),
      .retire              (retire),
      .free_granules       (free_granules),
      .free_pieces         (free_pieces),
      .short_room          (short_room)
  );

  // Tags freed by a commit reach the pool a cycle later, off the commit's long path
  reg free_valid_reg;
  reg [`IPN_TAG_W-1:0] free_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= commit_ok & commit_free;
    end
  end

  always @(posedge clk) begin
    free_tag_reg <= commit_tag;
  end

  // Tag map, looked up one cycle after the start beat
  always @(posedge clk) begin
    if (!rst_n) begin
      map_valid_reg <= {`IPN_TAGS{1'b0}};
    end else begin
      if (free_valid_reg) map_valid_reg[free_tag_reg] <= 1'b0;
      if (quarantine_valid) map_valid_reg[quarantine_tag] <= 1'b0;
      if (alloc_piece) map_valid_reg[alloc_tag] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (alloc_piece) map_piece_reg[alloc_tag] <= tail_index;
    lookup_hit_reg   <= lookup_valid & map_valid_reg[lookup_tag];
    lookup_piece_reg <= map_piece_reg[lookup_tag];
  end

  // A timeout needs the walker on its piece for two cycles, and the piece's tag cannot change
  // while it is live, so the tag sampled for the quarantine in the last cycle serves here
  assign walk_busy = walk_intake_busy | (lookup_valid & (lookup_tag == quarantine_tag));

  // The walker also holds off a piece whose flush waits behind a completion in flight,
  // because that flush can land in the cycle the piece falls due. The piece table reads
  // its deferred flush flag at the walker's pointer, like the waiting flag.
  wire walk_hold = commit_failure | walk_flush;

  ipn_cpl_timeout u_timeout (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_us           (time_us),
      .cpl_timeout_us    (cpl_timeout_us),
      .cpl_cfg_bus       (cpl_cfg_bus),
      .cpl_cfg_device    (cpl_cfg_device),
      .tail              (tail_ptr),
      .retire_ptr        (retire_ptr),
      .retire            (retire),
      .alloc_valid       (alloc_valid),
      .alloc_addr        (alloc_addr),
      .alloc_length      (alloc_length),
      .alloc_first_be    (alloc_first_be),
      .alloc_last_be     (alloc_last_be),
      .alloc_tc          (alloc_tc),
      .alloc_attr        (alloc_attr),
      .alloc_epoch       (alloc_epoch),
      .alloc_serial      (alloc_serial),
      .walk_ptr          (walk_ptr),
      .walk_index        (walk_index),
      .walk_tag_held     (walk_tag_held),
      .walk_entry_waiting(walk_waiting),
      .walk_issue_time   (walk_issue_time),
      .walk_tag          (walk_tag),
      .walk_busy         (walk_busy),
      .hold              (walk_hold),
      .walk_timeout      (walk_timeout),
      .walk_serial       (walk_serial),
      .walk_release      (walk_release),
      .quarantine_valid  (quarantine_valid),
      .quarantine_tag    (quarantine_tag),
      .ev_timeout_valid  (ev_timeout_valid),
      .ev_timeout_header (ev_timeout_header),
      .ev_timeout_epoch  (ev_timeout_epoch)
  );

  // What the splitter sees moves only with its ring entries and our frees, so a piece on
  // offer keeps its tag and its room. The one exception is a fall of the Extended Tag Field
  // Enable, after which the pool shows a short tag and the splitter withdraws a long one.
  ipn_tag_pool u_tag_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_us         (time_us),
      .cpl_timeout_us  (cpl_timeout_us),
      .ext_tag         (alloc_ext_tag),
      .alloc_tag_valid (alloc_tag_valid),
      .alloc_tag       (alloc_tag),
      .alloc_pop       (alloc_piece),
      .free_valid      (free_valid_reg),
      .free_tag        (free_tag_reg),
      .quarantine_valid(quarantine_valid),
      .quarantine_tag  (quarantine_tag),
      .free_count      (free_tag_count),
      .quarantine_count(quarantine_tag_count)
  );

  ipn_cpl_intake u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_rst_n      (cpl_rst_n),
      .cfg_bus         (cpl_cfg_bus),
      .cfg_device      (cpl_cfg_device),
      .beat_valid      (cpl_beat_valid),
      .beat_sop        (cpl_beat_sop),
      .beat_eop        (cpl_beat_eop),
      .beat_data       (cpl_beat_data),
      .rec_valid       (cpl_valid),
      .rec_header      (cpl_header),
      .rec_poisoned    (cpl_poisoned),
      .rec_malformed   (cpl_malformed),
      .rec_stamp       (cpl_stamp),
      .lookup_valid    (lookup_valid),
      .lookup_tag      (lookup_tag),
      .lookup_hit      (lookup_hit_reg),
      .lookup_piece    (lookup_piece_reg),
      .piece_index     (read_index),
      .piece_waiting   (read_waiting),
      .piece_granule   (read_granule),
      .piece_addr_dw   (read_addr_dw),
      .piece_first_byte(read_first_byte),
      .piece_length    (read_length),
      .piece_bytes     (read_bytes),
      .piece_received  (read_received),
      .insert_piece    (insert_piece),
      .insert_waiting  (insert_waiting),
      .insert_tag      (insert_tag),
      .flush_pieces    (flush_pieces),
      .alloc_valid     (alloc_valid),
      .alloc_index     (tail_index),
      .alloc_live      (alloc_piece),
      .alloc_tag       (alloc_tag),
      .commit_valid    (commit_valid),
      .commit_pass     (commit_pass),
      .commit_piece    (commit_piece),
      .commit_onehot   (commit_onehot),
      .commit_tag      (commit_tag),
      .commit_live     (commit_live),
      .commit_orphan   (table_commit_orphan),
      .commit_epoch    (commit_matched & table_commit_epoch),
      .commit_data     (commit_data),
      .commit_status   (commit_status),
      .commit_complete (commit_complete),
      .commit_received (commit_received),
      .commit_stamp    (commit_stamp),
      .commit_poison   (commit_poison),
      .commit_row_lo   (commit_row_lo),
      .commit_row_hi   (commit_row_hi),
      .kill_valid      (walk_release),
      .kill_piece      (walk_index),
      .walk_piece      (walk_index),
      .walk_busy       (walk_intake_busy),
      .ended_pieces    (ended_pieces),
      .even_wr_en      (even_wr_en),
      .even_wr_addr    (even_wr_addr),
      .even_wr_data    (even_wr_data),
      .odd_wr_en       (odd_wr_en),
      .odd_wr_addr     (odd_wr_addr),
      .odd_wr_data     (odd_wr_data),
      .ev_valid        (ev_cpl_valid),
      .ev_err_type     (ev_cpl_err_type),
      .ev_reason       (ev_cpl_reason),
      .ev_header       (ev_cpl_header),
      .ev_epoch        (ev_cpl_epoch)
  );

  ipn_cbuf u_cbuf (
      .clk         (clk),
      .even_wr_en  (even_wr_en),
      .even_wr_addr(even_wr_addr),
      .even_wr_data(even_wr_data),
      .odd_wr_en   (odd_wr_en),
      .odd_wr_addr (odd_wr_addr),
      .odd_wr_data (odd_wr_data),
      .rd_en       (cbuf_rd_en),
      .rd_row      (cbuf_rd_row),
      .rd_data     (cbuf_rd_data)
  );

  // Return fields, read at the return engine's piece
  wire [ReturnW-1:0] return_word;

  ipn_ram_1r1w #(
      .DEPTH(Pieces),
      .WIDTH(ReturnW)
  ) u_return_ram (
      .clk(clk),
      .wr_en(alloc_valid),
      .wr_addr(tail_index),
      .wr_data({
        alloc_requester_id,
        alloc_orig_tag,
        alloc_tc,
        alloc_attr,
        alloc_remaining,
        alloc_serial,
        alloc_first,
        alloc_last,
        alloc_dead,
        alloc_epoch
      }),
      .rd_en(1'b1),
      .rd_addr(return_index),
      .rd_data(return_word)
  );


  // Snapshot of the return engine's piece
  reg [IndexW:0] head_sample_reg;
  reg head_present_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_sample_reg  <= {(IndexW + 1) {1'b0}};
      head_present_reg <= 1'b0;
    end else begin
      head_sample_reg  <= return_ptr;
      head_present_reg <= (return_ptr != tail_ptr);
    end
  end

  assign head_sync = (head_sample_reg == return_ptr);
  assign head_present = head_present_reg;
  assign {head_requester_id, head_orig_tag, head_tc, head_attr, head_remaining, head_serial,
          head_first, head_last, head_dead, head_epoch} = return_word;

  ipn_piece_table u_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_rst_n           (req_rst_n),
      .flush               (flush),
      .time_us             (time_us),
      .alloc_valid         (alloc_valid),
      .alloc_piece         (alloc_piece),
      .alloc_index         (tail_index),
      .alloc_dead          (alloc_dead),
      .alloc_addr          (alloc_addr[`IPN_GRANULE_DW_W+1:0]),
      .alloc_length        (alloc_length),
      .alloc_first_be      (alloc_first_be),
      .alloc_bytes         (alloc_bytes),
      .alloc_granule       (gran_tail),
      .alloc_granules      (alloc_granules),
      .alloc_serial        (alloc_serial),
      .alloc_tag           (alloc_tag),
      .alloc_window        (alloc_window),
      .alloc_epoch         (alloc_epoch),
      .alloc_inherits      (alloc_inherits),
      .alloc_status        (alloc_status),
      .mark_valid          (mark_valid),
      .mark_first          (mark_first),
      .mark_serial         (mark_serial),
      .mark_status         (mark_status),
      .commit_hits         (commit_hits),
      .commit_onehot       (commit_onehot),
      .commit_free         (commit_free),
      .commit_end_data     (commit_end_data),
      .commit_data         (commit_data),
      .commit_status       (commit_status),
      .commit_received     (commit_received),
      .commit_stamp        (commit_stamp),
      .commit_poison       (commit_poison),
      .commit_row_lo       (commit_row_lo),
      .commit_row_hi       (commit_row_hi),
      .commit_piece        (commit_piece),
      .commit_tag_held     (table_commit_tag_held),
      .commit_tag          (table_commit_tag),
      .commit_orphan       (table_commit_orphan),
      .commit_ended        (table_commit_ended),
      .commit_epoch        (table_commit_epoch),
      .commit_serial       (commit_serial),
      .ended_pieces        (ended_pieces),
      .flush_pieces        (flush_pieces),
      .walk_timeout        (walk_timeout),
      .walk_release        (walk_release),
      .walk_index          (walk_index),
      .walk_tag_held       (walk_tag_held),
      .walk_waiting        (walk_waiting),
      .walk_issue_time     (walk_issue_time),
      .walk_tag            (walk_tag),
      .walk_ended          (walk_ended),
      .walk_flush          (walk_flush),
      .close_valid         (close_valid),
      .close_mark          (close_mark),
      .return_index        (return_index),
      .read_index          (read_index),
      .read_waiting        (read_waiting),
      .read_granule        (read_granule),
      .read_addr_dw        (read_addr_dw),
      .read_first_byte     (read_first_byte),
      .read_length         (read_length),
      .read_bytes          (read_bytes),
      .read_received       (read_received),
      .insert_index        (insert_piece),
      .insert_waiting      (insert_waiting),
      .insert_tag          (insert_tag),
      .retire_index        (retire_index),
      .retire_tag_held     (retire_tag_held),
      .retire_next_index   (retire_index_next),
      .retire_next_granules(retire_next_granules),
      .retire_next_mark    (retire_next_mark),
      .head_granule        (head_granule),
      .head_addr_dw        (head_addr_dw),
      .head_first_byte     (head_first_byte),
      .head_length         (head_length),
      .head_bytes          (head_bytes),
      .head_received       (head_received),
      .head_waiting        (head_waiting),
      .head_complete       (head_complete),
      .head_tag_held       (head_tag_held),
      .head_status         (head_status),
      .head_ended          (head_ended),
      .head_request_status (head_request_status),
      .head_orphan         (head_orphan),
      .head_stamp          (head_stamp),
      .head_poison         (head_poison),
      .head_poison_lo      (head_poison_lo),
      .head_poison_hi      (head_poison_hi),
      .piece_window_busy   (piece_window_busy)
  );

  // Emptiness
  reg ring_empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_empty_reg <= 1'b1;
    end else begin
      ring_empty_reg <= (retire_ptr == tail_ptr) & ~alloc_valid;
    end
  end

  assign ring_empty = ring_empty_reg;

endmodule
