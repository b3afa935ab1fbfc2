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
  localparam reg [IndexW:0] RingSize = `IPN_PIECES;
  localparam reg [`IPN_GRANULE_W:0] GranuleCount = `IPN_GRANULES;
  localparam integer GranulePadW = `IPN_GRANULE_W + 1 - `IPN_MAX_PIECE_GRANULES_W;
  localparam integer RowW = `IPN_PIECE_ROW_W;
  localparam integer SerialW = `IPN_REQ_SERIAL_W;
  localparam reg [1:0] StatusNone = 2'd0;
  localparam reg [1:0] StatusUr = 2'd1;
  localparam reg [1:0] StatusCa = 2'd2;
  localparam reg [1:0] StatusAbort = 2'd3;

  integer e;

  function automatic [1:0] first_enabled(input reg [`IPN_BE_W-1:0] be);
    casez (be)
      4'b???1: first_enabled = 2'd0;
      4'b??10: first_enabled = 2'd1;
      4'b?100: first_enabled = 2'd2;
      4'b1000: first_enabled = 2'd3;
      default: first_enabled = 2'd0;
    endcase
  endfunction

  wire flush = containment | ~cpl_rst_n;

  // Ring pointers, one wrap bit above the index
  reg [IndexW:0] tail_reg;
  reg [IndexW:0] return_reg;
  reg [IndexW:0] retire_reg;
  reg [`IPN_GRANULE_W:0] gran_tail_reg;
  reg [`IPN_GRANULE_W:0] free_granules_reg;
  reg [IndexW:0] free_pieces_reg;
  wire [IndexW-1:0] tail_index = tail_reg[IndexW-1:0];
  wire [IndexW-1:0] return_index = return_reg[IndexW-1:0];
  wire [IndexW-1:0] retire_index = retire_reg[IndexW-1:0];

  // Piece flags
  reg [Pieces-1:0] tag_held_reg;
  reg [Pieces-1:0] waiting_reg;
  reg [Pieces-1:0] complete_reg;
  reg [Pieces-1:0] orphan_reg;
  reg [Pieces-1:0] ended_reg;
  reg [Pieces-1:0] poison_reg;
  reg [Pieces-1:0] window_reg;
  reg [Pieces-1:0] epoch_reg;

  // Piece fields for intake, timeout and retire
  reg [`IPN_GRANULE_W-1:0] granule_reg[0:Pieces-1];
  reg [`IPN_MAX_PIECE_GRANULES_W-1:0] granules_reg[0:Pieces-1];
  reg [`IPN_GRANULE_DW_W-1:0] addr_dw_reg[0:Pieces-1];
  reg [1:0] first_byte_reg[0:Pieces-1];
  reg [`IPN_LEN_W:0] length_reg[0:Pieces-1];
  reg [BytesW-1:0] bytes_reg[0:Pieces-1];
  reg [BytesW-1:0] received_reg[0:Pieces-1];
  reg [`IPN_US_W-1:0] issue_time_reg[0:Pieces-1];
  reg [`IPN_TAG_W-1:0] tag_reg[0:Pieces-1];
  // Serials of all pieces in one word, so the compare of every piece with a mark takes
  // fixed slices rather than reads of an array
  reg [Pieces*SerialW-1:0] serials_reg;
  reg [1:0] request_status_reg[0:Pieces-1];
  reg [`IPN_SEQ_W-1:0] stamp_reg[0:Pieces-1];
  reg [RowW-1:0] poison_lo_reg[0:Pieces-1];
  reg [RowW-1:0] poison_hi_reg[0:Pieces-1];
  reg [1:0] status_reg[0:Pieces-1];
  reg [`IPN_RCPL_COUNT_W-1:0] close_mark_reg[0:Pieces-1];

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

  wire commit_matched = tag_held_reg[commit_piece] & (tag_reg[commit_piece] == commit_tag);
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

  // Failures that end a request: a completer's UR or CA, a timeout, or a dead entry. The
  // first one in time decides the request's status, and every piece of the request is
  // marked ended in the next cycle. The candidates are looked up before the commit decides,
  // because the commit's live check already takes most of the cycle.
  reg mark_valid_reg;
  reg mark_first_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] mark_serial_reg;
  reg [1:0] mark_status_reg;
  reg end_valid_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] end_serial_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] last_serial_reg;
  reg last_ended_reg;
  reg [1:0] last_status_reg;

  wire alloc_piece = alloc_valid & ~alloc_dead;
  wire mark_hits_alloc = mark_valid_reg & (mark_serial_reg == alloc_serial);
  wire alloc_inherits = ~alloc_first & (last_ended_reg | mark_hits_alloc);
  wire [1:0] alloc_status = (mark_hits_alloc & mark_first_reg) ? mark_status_reg : last_status_reg;

  // Pieces of the request being marked, from the one compare per piece that the mark needs
  // anyway. A request has ended, or ends now, when its piece shows either.
  reg [Pieces-1:0] mark_hits;
  reg [Pieces-1:0] ended_now;

  always @(*) begin
    for (e = 0; e < Pieces; e = e + 1) begin
      mark_hits[e] = mark_valid_reg && (serials_reg[e*SerialW+:SerialW] == mark_serial_reg);
    end
    ended_now = ended_reg | mark_hits;
  end

  // The walker's serial comes with the issued piece from the timeout's RAM
  wire [`IPN_REQ_SERIAL_W-1:0] commit_serial = serials_reg[commit_piece*SerialW+:SerialW];
  wire [`IPN_REQ_SERIAL_W-1:0] walk_serial;
  wire commit_first = ~ended_now[commit_piece];
  wire walk_first = ~ended_now[walk_index];
  wire dead_failure = alloc_valid & alloc_dead & ~commit_failure & ~walk_timeout;
  wire fail_now = commit_failure | walk_timeout | dead_failure;
  wire [`IPN_REQ_SERIAL_W-1:0] fail_serial = commit_failure ? commit_serial :
      walk_timeout ? walk_serial : alloc_serial;
  wire fail_first = commit_failure ? commit_first : walk_timeout ? walk_first : ~alloc_inherits;
  wire [1:0] fail_status = ~commit_failure ? StatusAbort :
      (commit_status == `IPN_CPL_UR) ? StatusUr : StatusCa;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_reg <= 1'b0;
      end_valid_reg  <= 1'b0;
      last_ended_reg <= 1'b0;
    end else begin
      mark_valid_reg <= fail_now;
      end_valid_reg  <= commit_failure ? commit_first : (walk_timeout & walk_first);
      if (alloc_valid) begin
        last_ended_reg <= alloc_inherits;
      end else if (mark_valid_reg & (mark_serial_reg == last_serial_reg)) begin
        last_ended_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    mark_first_reg  <= fail_first;
    mark_serial_reg <= fail_serial;
    mark_status_reg <= fail_status;
    end_serial_reg  <= fail_serial;
    if (alloc_valid) begin
      last_serial_reg <= alloc_serial;
      last_status_reg <= alloc_status;
    end else if (mark_valid_reg & mark_first_reg & (mark_serial_reg == last_serial_reg)) begin
      last_status_reg <= mark_status_reg;
    end
  end

  assign end_valid  = end_valid_reg;
  assign end_serial = end_serial_reg;

  // Retire at the head
  // The close mark and the granules of the piece at the retire pointer are kept in
  // registers, loaded from the entry that the pointer will show next, so the retire decision
  // and the free count start from registers.
  reg [`IPN_RCPL_COUNT_W-1:0] retire_mark_reg;
  reg [`IPN_MAX_PIECE_GRANULES_W-1:0] retire_granules_reg;
  wire retire_ready = (retire_reg != return_reg) & ~tag_held_reg[retire_index];
  wire [`IPN_RCPL_COUNT_W-1:0] unsent = retire_mark_reg - sent_count;
  wire retire = retire_ready &
      ((unsent == {`IPN_RCPL_COUNT_W{1'b0}}) | unsent[`IPN_RCPL_COUNT_W-1]);
  wire [IndexW-1:0] retire_index_next = retire_index + 1'b1;
  wire [`IPN_RCPL_COUNT_W-1:0] mark_at_next = (close_valid && return_index == retire_index_next) ?
      close_mark : close_mark_reg[retire_index_next];
  wire [`IPN_RCPL_COUNT_W-1:0] mark_at_same = (close_valid && return_index == retire_index) ?
      close_mark : retire_mark_reg;
  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] granules_at_next =
      (alloc_valid && tail_index == retire_index_next) ? alloc_granules :
      granules_reg[retire_index_next];
  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] granules_at_same =
      (alloc_valid && tail_index == retire_index) ? alloc_granules : retire_granules_reg;

  always @(posedge clk) begin
    retire_mark_reg     <= retire ? mark_at_next : mark_at_same;
    retire_granules_reg <= retire ? granules_at_next : granules_at_same;
  end

  // Free counts
  // The four outcomes of this cycle's issue and retirement are summed beside the retire
  // decision and picked by it at the end.
  wire [`IPN_GRANULE_W:0] granules_in = {{GranulePadW{1'b0}}, alloc_granules};
  wire [`IPN_GRANULE_W:0] granules_out = {{GranulePadW{1'b0}}, retire_granules_reg};
  wire [`IPN_GRANULE_W:0] free_after_out = free_granules_reg + granules_out;
  wire [`IPN_GRANULE_W:0] free_after_in = free_granules_reg - granules_in;
  wire [`IPN_GRANULE_W:0] free_after_both = free_after_out - granules_in;
  wire [IndexW:0] pieces_after_out = free_pieces_reg + {{IndexW{1'b0}}, 1'b1};
  wire [IndexW:0] pieces_after_in = free_pieces_reg - {{IndexW{1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg          <= {(IndexW + 1) {1'b0}};
      return_reg        <= {(IndexW + 1) {1'b0}};
      retire_reg        <= {(IndexW + 1) {1'b0}};
      gran_tail_reg     <= {(`IPN_GRANULE_W + 1) {1'b0}};
      free_granules_reg <= GranuleCount;
      free_pieces_reg   <= RingSize;
    end else begin
      if (alloc_valid) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (alloc_piece) begin
        gran_tail_reg <= gran_tail_reg + granules_in;
      end
      if (close_valid) begin
        return_reg <= return_reg + 1'b1;
      end
      if (retire) begin
        retire_reg <= retire_reg + 1'b1;
      end
      case ({
        alloc_piece, retire
      })
        2'b01:   free_granules_reg <= free_after_out;
        2'b10:   free_granules_reg <= free_after_in;
        2'b11:   free_granules_reg <= free_after_both;
        default: free_granules_reg <= free_granules_reg;
      endcase
      case ({
        alloc_valid, retire
      })
        2'b01:   free_pieces_reg <= pieces_after_out;
        2'b10:   free_pieces_reg <= pieces_after_in;
        default: free_pieces_reg <= free_pieces_reg;
      endcase
    end
  end

  assign free_granules = free_granules_reg;
  assign free_pieces   = free_pieces_reg;

  // Containment and a reset of Y end every waiting piece with CA. A piece whose completion
  // has fully arrived but not yet committed is ended only after that commit, so the
  // completion that arrived first wins.
  reg  [Pieces-1:0] flush_pending_reg;
  reg  [Pieces-1:0] flush_now;
  wire [Pieces-1:0] flush_pieces = {Pieces{flush}} | flush_pending_reg;

  always @(*) begin
    for (e = 0; e < Pieces; e = e + 1) begin
      flush_now[e] = flush_pieces[e] & waiting_reg[e] & ~ended_pieces[e] &
          ~(commit_end_data & commit_onehot[e]);
    end
  end

  // Flags
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_held_reg <= {Pieces{1'b0}};
      waiting_reg  <= {Pieces{1'b0}};
      complete_reg <= {Pieces{1'b0}};
      orphan_reg   <= {Pieces{1'b0}};
      ended_reg    <= {Pieces{1'b0}};
      poison_reg   <= {Pieces{1'b0}};
      flush_pending_reg <= {Pieces{1'b0}};
    end else begin
      for (e = 0; e < Pieces; e = e + 1) begin
        if (flush_now[e]) waiting_reg[e] <= 1'b0;
        flush_pending_reg[e] <= (flush | flush_pending_reg[e]) & waiting_reg[e] & ~flush_now[e];
        if (!req_rst_n) begin
          orphan_reg[e] <= 1'b1;
        end
        if (mark_hits[e]) begin
          ended_reg[e] <= 1'b1;
        end
      end
      for (e = 0; e < Pieces; e = e + 1) begin
        if (commit_hits[e]) begin
          if (commit_free) begin
            tag_held_reg[e] <= 1'b0;
            waiting_reg[e]  <= 1'b0;
          end
          complete_reg[e] <= commit_end_data;
          if (commit_poison) poison_reg[e] <= 1'b1;
        end
      end
      if (walk_release) begin
        tag_held_reg[walk_index] <= 1'b0;
        waiting_reg[walk_index]  <= 1'b0;
      end
      if (alloc_valid) begin
        tag_held_reg[tail_index] <= alloc_piece;
        waiting_reg[tail_index]  <= alloc_piece;
        complete_reg[tail_index] <= 1'b0;
        orphan_reg[tail_index]   <= ~req_rst_n;
        ended_reg[tail_index]    <= alloc_inherits;
        poison_reg[tail_index]   <= 1'b0;
      end
    end
  end

  // Fields
  always @(posedge clk) begin
    for (e = 0; e < Pieces; e = e + 1) begin
      if (mark_hits[e] && mark_first_reg) begin
        request_status_reg[e] <= mark_status_reg;
      end
      if (flush_now[e]) status_reg[e] <= StatusAbort;
    end
    for (e = 0; e < Pieces; e = e + 1) begin
      if (commit_hits[e]) begin
        if (commit_data) begin
          received_reg[e] <= commit_received;
          stamp_reg[e]    <= commit_stamp;
        end else begin
          status_reg[e] <= (commit_status == `IPN_CPL_UR) ? StatusUr : StatusCa;
        end
        if (commit_poison) begin
          if (!poison_reg[e]) poison_lo_reg[e] <= commit_row_lo;
          poison_hi_reg[e] <= commit_row_hi;
        end
      end
    end
    if (walk_timeout) begin
      status_reg[walk_index] <= StatusAbort;
    end
    if (close_valid) begin
      close_mark_reg[return_index] <= close_mark;
    end
    if (alloc_valid) begin
      granule_reg[tail_index] <= gran_tail_reg[`IPN_GRANULE_W-1:0];
      granules_reg[tail_index] <= alloc_granules;
      addr_dw_reg[tail_index] <= alloc_addr[`IPN_GRANULE_DW_W+1:2];
      first_byte_reg[tail_index] <= alloc_dead ? alloc_addr[1:0] : first_enabled(alloc_first_be);
      length_reg[tail_index] <= {alloc_length == {`IPN_LEN_W{1'b0}}, alloc_length};
      bytes_reg[tail_index] <= alloc_bytes;
      received_reg[tail_index] <= {BytesW{1'b0}};
      issue_time_reg[tail_index] <= time_us;
      tag_reg[tail_index] <= alloc_tag;
      serials_reg[tail_index*SerialW+:SerialW] <= alloc_serial;
      request_status_reg[tail_index] <= alloc_status;
      stamp_reg[tail_index] <= {`IPN_SEQ_W{1'b0}};
      status_reg[tail_index] <= alloc_dead ? StatusAbort : StatusNone;
      window_reg[tail_index] <= alloc_window;
      epoch_reg[tail_index] <= alloc_epoch;
    end
  end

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

  ipn_cpl_timeout u_timeout (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_us           (time_us),
      .cpl_timeout_us    (cpl_timeout_us),
      .cpl_cfg_bus       (cpl_cfg_bus),
      .cpl_cfg_device    (cpl_cfg_device),
      .tail              (tail_reg),
      .retire_ptr        (retire_reg),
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
      .walk_tag_held     (tag_held_reg[walk_index]),
      .walk_entry_waiting(waiting_reg[walk_index]),
      .walk_issue_time   (issue_time_reg[walk_index]),
      .walk_tag          (tag_reg[walk_index]),
      .walk_busy         (walk_busy),
      .hold              (commit_failure | flush),
      .walk_timeout      (walk_timeout),
      .walk_serial       (walk_serial),
      .walk_release      (walk_release),
      .quarantine_valid  (quarantine_valid),
      .quarantine_tag    (quarantine_tag),
      .ev_timeout_valid  (ev_timeout_valid),
      .ev_timeout_header (ev_timeout_header),
      .ev_timeout_epoch  (ev_timeout_epoch)
  );

  ipn_tag_pool u_tag_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_us         (time_us),
      .cpl_timeout_us  (cpl_timeout_us),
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
      .piece_waiting   (waiting_reg[read_index]),
      .piece_granule   (granule_reg[read_index]),
      .piece_addr_dw   (addr_dw_reg[read_index]),
      .piece_first_byte(first_byte_reg[read_index]),
      .piece_length    (length_reg[read_index]),
      .piece_bytes     (bytes_reg[read_index]),
      .piece_received  (received_reg[read_index]),
      .insert_piece    (insert_piece),
      .insert_waiting  (waiting_reg[insert_piece]),
      .insert_tag      (tag_reg[insert_piece]),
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
      .commit_orphan   (orphan_reg[commit_piece] | ended_reg[commit_piece]),
      .commit_epoch    (commit_matched & epoch_reg[commit_piece]),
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
  reg [`IPN_GRANULE_W-1:0] head_granule_reg;
  reg [`IPN_GRANULE_DW_W-1:0] head_addr_dw_reg;
  reg [1:0] head_first_byte_reg;
  reg [`IPN_LEN_W:0] head_length_reg;
  reg [BytesW-1:0] head_bytes_reg;
  reg [BytesW-1:0] head_received_reg;
  reg head_waiting_reg;
  reg head_complete_reg;
  reg head_tag_held_reg;
  reg [1:0] head_status_reg;
  reg head_orphan_reg;
  reg head_ended_reg;
  reg [1:0] head_request_status_reg;
  reg [`IPN_SEQ_W-1:0] head_stamp_reg;
  reg head_poison_reg;
  reg [RowW-1:0] head_poison_lo_reg;
  reg [RowW-1:0] head_poison_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_sample_reg  <= {(IndexW + 1) {1'b0}};
      head_present_reg <= 1'b0;
    end else begin
      head_sample_reg  <= return_reg;
      head_present_reg <= (return_reg != tail_reg);
    end
  end

  always @(posedge clk) begin
    head_granule_reg        <= granule_reg[return_index];
    head_addr_dw_reg        <= addr_dw_reg[return_index];
    head_first_byte_reg     <= first_byte_reg[return_index];
    head_length_reg         <= length_reg[return_index];
    head_bytes_reg          <= bytes_reg[return_index];
    head_received_reg       <= received_reg[return_index];
    head_waiting_reg        <= waiting_reg[return_index];
    head_complete_reg       <= complete_reg[return_index];
    head_tag_held_reg       <= tag_held_reg[return_index];
    head_status_reg         <= status_reg[return_index];
    head_orphan_reg         <= orphan_reg[return_index];
    head_ended_reg          <= ended_reg[return_index];
    head_request_status_reg <= request_status_reg[return_index];
    head_stamp_reg          <= stamp_reg[return_index];
    head_poison_reg         <= poison_reg[return_index];
    head_poison_lo_reg      <= poison_lo_reg[return_index];
    head_poison_hi_reg      <= poison_hi_reg[return_index];
  end

  assign head_sync = (head_sample_reg == return_reg);
  assign head_present = head_present_reg;
  assign head_granule = head_granule_reg;
  assign head_addr_dw = head_addr_dw_reg;
  assign head_first_byte = head_first_byte_reg;
  assign head_length = head_length_reg;
  assign head_bytes = head_bytes_reg;
  assign head_received = head_received_reg;
  assign head_waiting = head_waiting_reg;
  assign head_complete = head_complete_reg;
  assign head_tag_held = head_tag_held_reg;
  assign head_status = head_status_reg;
  assign head_orphan = head_orphan_reg;
  assign head_ended = head_ended_reg;
  assign head_request_status = head_request_status_reg;
  assign head_stamp = head_stamp_reg;
  assign head_poison = head_poison_reg;
  assign head_poison_lo = head_poison_lo_reg;
  assign head_poison_hi = head_poison_hi_reg;
  assign {head_requester_id, head_orig_tag, head_tc, head_attr, head_remaining, head_serial,
          head_first, head_last, head_dead, head_epoch} = return_word;


  // Window drain and emptiness
  reg [`IPN_WINDOWS-1:0] window_busy_reg;
  reg ring_empty_reg;
  wire [Pieces-1:0] pending = waiting_reg & ~ended_reg & ~orphan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_busy_reg <= {`IPN_WINDOWS{1'b0}};
      ring_empty_reg  <= 1'b1;
    end else begin
      // A piece issued in this cycle counts at once, because the splitter stops counting it
      window_busy_reg[`IPN_WIN_DIRECT] <= |(pending & ~window_reg) |
          (alloc_piece & (alloc_window == `IPN_WIN_DIRECT));
      window_busy_reg[`IPN_WIN_LUT] <= |(pending & window_reg) |
          (alloc_piece & (alloc_window == `IPN_WIN_LUT));
      ring_empty_reg <= (retire_reg == tail_reg) & ~alloc_valid;
    end
  end

  assign piece_window_busy = window_busy_reg;
  assign ring_empty = ring_empty_reg;

endmodule
