// Flags and fields of the tracker's 128 ring entries, in flops, with every read port that
// intake, the timeout walker, the retire logic and the return engine need. Issue writes
// the tail entry, and commits, flushes, end marks, timeouts and closes update the rest.

`include "ipn_defs.vh"

module ipn_piece_table (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire flush,

    input wire [`IPN_US_W-1:0] time_us,

    // Issue into the tail entry
    input wire                                 alloc_valid,
    input wire                                 alloc_piece,
    input wire [             `IPN_PIECE_W-1:0] alloc_index,
    input wire                                 alloc_dead,
    input wire [        `IPN_GRANULE_DW_W+1:0] alloc_addr,
    input wire [               `IPN_LEN_W-1:0] alloc_length,
    input wire [                `IPN_BE_W-1:0] alloc_first_be,
    input wire [         `IPN_REQ_BYTES_W-1:0] alloc_bytes,
    input wire [           `IPN_GRANULE_W-1:0] alloc_granule,
    input wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    input wire [        `IPN_REQ_SERIAL_W-1:0] alloc_serial,
    input wire [               `IPN_TAG_W-1:0] alloc_tag,
    input wire                                 alloc_window,
    input wire                                 alloc_epoch,
    input wire                                 alloc_inherits,
    input wire [                          1:0] alloc_status,

    // End mark of a request
    input wire                         mark_valid,
    input wire                         mark_first,
    input wire [`IPN_REQ_SERIAL_W-1:0] mark_serial,
    input wire [                  1:0] mark_status,

    // Commit of intake
    input  wire [      `IPN_PIECES-1:0] commit_hits,
    input  wire [      `IPN_PIECES-1:0] commit_onehot,
    input  wire                         commit_free,
    input  wire                         commit_end_data,
    input  wire                         commit_data,
    input  wire [`IPN_CPL_STATUS_W-1:0] commit_status,
    input  wire [ `IPN_REQ_BYTES_W-1:0] commit_received,
    input  wire [       `IPN_SEQ_W-1:0] commit_stamp,
    input  wire                         commit_poison,
    input  wire [ `IPN_PIECE_ROW_W-1:0] commit_row_lo,
    input  wire [ `IPN_PIECE_ROW_W-1:0] commit_row_hi,
    input  wire [     `IPN_PIECE_W-1:0] commit_piece,
    output wire                         commit_tag_held,
    output wire [       `IPN_TAG_W-1:0] commit_tag,
    output wire                         commit_orphan,
    output wire                         commit_ended,
    output wire                         commit_epoch,
    output wire [`IPN_REQ_SERIAL_W-1:0] commit_serial,

    // Containment and a reset of Y end every waiting piece, after any commit in flight
    input  wire [`IPN_PIECES-1:0] ended_pieces,
    output wire [`IPN_PIECES-1:0] flush_pieces,

    // Timeout walker
    input  wire                    walk_timeout,
    input  wire                    walk_release,
    input  wire [`IPN_PIECE_W-1:0] walk_index,
    output wire                    walk_tag_held,
    output wire                    walk_waiting,
    output wire [   `IPN_US_W-1:0] walk_issue_time,
    output wire [  `IPN_TAG_W-1:0] walk_tag,
    output wire                    walk_ended,
    output wire                    walk_flush,

    // Return engine closes its piece
    input wire                         close_valid,
    input wire [`IPN_RCPL_COUNT_W-1:0] close_mark,
    input wire [     `IPN_PIECE_W-1:0] return_index,

    // Intake's piece read and insert check
    input  wire [     `IPN_PIECE_W-1:0] read_index,
    output wire                         read_waiting,
    output wire [   `IPN_GRANULE_W-1:0] read_granule,
    output wire [`IPN_GRANULE_DW_W-1:0] read_addr_dw,
    output wire [                  1:0] read_first_byte,
    output wire [         `IPN_LEN_W:0] read_length,
    output wire [ `IPN_REQ_BYTES_W-1:0] read_bytes,
    output wire [ `IPN_REQ_BYTES_W-1:0] read_received,
    input  wire [     `IPN_PIECE_W-1:0] insert_index,
    output wire                         insert_waiting,
    output wire [       `IPN_TAG_W-1:0] insert_tag,

    // Entries at the retire pointer and behind it
    input  wire [             `IPN_PIECE_W-1:0] retire_index,
    output wire                                 retire_tag_held,
    input  wire [             `IPN_PIECE_W-1:0] retire_next_index,
    output wire [`IPN_MAX_PIECE_GRANULES_W-1:0] retire_next_granules,
    output wire [        `IPN_RCPL_COUNT_W-1:0] retire_next_mark,

    // Snapshot of the return engine's piece, one cycle old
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
    output wire [       `IPN_SEQ_W-1:0] head_stamp,
    output wire                         head_poison,
    output wire [ `IPN_PIECE_ROW_W-1:0] head_poison_lo,
    output wire [ `IPN_PIECE_ROW_W-1:0] head_poison_hi,

    output wire [`IPN_WINDOWS-1:0] piece_window_busy
);

  localparam integer Pieces = `IPN_PIECES;
  localparam integer BytesW = `IPN_REQ_BYTES_W;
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

  // Piece flags
  reg [Pieces-1:0] tag_held_reg;
  reg [Pieces-1:0] waiting_reg;
  reg [Pieces-1:0] complete_reg;
  reg [Pieces-1:0] orphan_reg;
  reg [Pieces-1:0] ended_reg;
  reg [Pieces-1:0] poison_reg;
  reg [Pieces-1:0] late_reg;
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

  // Pieces of the request being marked, from the one compare per piece that the mark needs
  // anyway. A request has ended, or ends now, when its piece shows either.
  reg [Pieces-1:0] mark_hits;
  reg [Pieces-1:0] ended_now;

  always @(*) begin
    for (e = 0; e < Pieces; e = e + 1) begin
      mark_hits[e] = mark_valid && (serials_reg[e*SerialW+:SerialW] == mark_serial);
    end
    ended_now = ended_reg | mark_hits;
  end

  // A piece whose completion has fully arrived but not yet committed is ended only after
  // that commit, so the completion that arrived first wins.
  reg [Pieces-1:0] flush_pending_reg;
  reg [Pieces-1:0] flush_now;

  assign flush_pieces = {Pieces{flush}} | flush_pending_reg;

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
      late_reg <= {Pieces{1'b0}};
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
      // Data committed once the request has ended, the mark's own cycle included, came
      // after the failure and is kept out of the prefix that may still be returned
      for (e = 0; e < Pieces; e = e + 1) begin
        if (commit_hits[e]) begin
          if (commit_free) begin
            tag_held_reg[e] <= 1'b0;
            waiting_reg[e]  <= 1'b0;
          end
          complete_reg[e] <= commit_end_data;
          if (commit_poison) poison_reg[e] <= 1'b1;
          if (commit_data && ended_now[e]) late_reg[e] <= 1'b1;
        end
      end
      if (walk_release) begin
        tag_held_reg[walk_index] <= 1'b0;
        waiting_reg[walk_index]  <= 1'b0;
      end
      if (alloc_valid) begin
        tag_held_reg[alloc_index] <= alloc_piece;
        waiting_reg[alloc_index]  <= alloc_piece;
        complete_reg[alloc_index] <= 1'b0;
        orphan_reg[alloc_index]   <= ~req_rst_n;
        ended_reg[alloc_index]    <= alloc_inherits;
        poison_reg[alloc_index]   <= 1'b0;
        late_reg[alloc_index]     <= 1'b0;
      end
    end
  end

  // Fields
  always @(posedge clk) begin
    for (e = 0; e < Pieces; e = e + 1) begin
      if (mark_hits[e] && mark_first) begin
        request_status_reg[e] <= mark_status;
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
      granule_reg[alloc_index] <= alloc_granule;
      granules_reg[alloc_index] <= alloc_granules;
      addr_dw_reg[alloc_index] <= alloc_addr[`IPN_GRANULE_DW_W+1:2];
      first_byte_reg[alloc_index] <= alloc_dead ? alloc_addr[1:0] : first_enabled(alloc_first_be);
      length_reg[alloc_index] <= {alloc_length == {`IPN_LEN_W{1'b0}}, alloc_length};
      bytes_reg[alloc_index] <= alloc_bytes;
      received_reg[alloc_index] <= {BytesW{1'b0}};
      issue_time_reg[alloc_index] <= time_us;
      tag_reg[alloc_index] <= alloc_tag;
      serials_reg[alloc_index*SerialW+:SerialW] <= alloc_serial;
      request_status_reg[alloc_index] <= alloc_status;
      stamp_reg[alloc_index] <= {`IPN_SEQ_W{1'b0}};
      status_reg[alloc_index] <= alloc_dead ? StatusAbort : StatusNone;
      window_reg[alloc_index] <= alloc_window;
      epoch_reg[alloc_index] <= alloc_epoch;
    end
  end

  // Read ports
  assign commit_tag_held      = tag_held_reg[commit_piece];
  assign commit_tag           = tag_reg[commit_piece];
  assign commit_orphan        = orphan_reg[commit_piece] | ended_now[commit_piece];
  assign commit_ended         = ended_now[commit_piece];
  assign commit_epoch         = epoch_reg[commit_piece];
  assign commit_serial        = serials_reg[commit_piece*SerialW+:SerialW];
  assign walk_tag_held        = tag_held_reg[walk_index];
  assign walk_waiting         = waiting_reg[walk_index];
  assign walk_issue_time      = issue_time_reg[walk_index];
  assign walk_tag             = tag_reg[walk_index];
  assign walk_ended           = ended_now[walk_index];
  assign walk_flush           = flush_pieces[walk_index];
  assign read_waiting         = waiting_reg[read_index];
  assign read_granule         = granule_reg[read_index];
  assign read_addr_dw         = addr_dw_reg[read_index];
  assign read_first_byte      = first_byte_reg[read_index];
  assign read_length          = length_reg[read_index];
  assign read_bytes           = bytes_reg[read_index];
  assign read_received        = received_reg[read_index];
  assign insert_waiting       = waiting_reg[insert_index];
  assign insert_tag           = tag_reg[insert_index];
  assign retire_tag_held      = tag_held_reg[retire_index];
  assign retire_next_granules = granules_reg[retire_next_index];
  assign retire_next_mark     = close_mark_reg[retire_next_index];

  // Snapshot of the return engine's piece
  // A piece with late data shows nothing arrived, so the engine sends the request's status
  // from where it stands. The piece's data that came before the end is held back as well,
  // because one flag is kept rather than a second byte count.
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
    head_granule_reg        <= granule_reg[return_index];
    head_addr_dw_reg        <= addr_dw_reg[return_index];
    head_first_byte_reg     <= first_byte_reg[return_index];
    head_length_reg         <= length_reg[return_index];
    head_bytes_reg          <= bytes_reg[return_index];
    head_received_reg       <= late_reg[return_index] ? {BytesW{1'b0}} : received_reg[return_index];
    head_waiting_reg        <= waiting_reg[return_index];
    head_complete_reg       <= complete_reg[return_index] & ~late_reg[return_index];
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

  // Window drain
  reg [`IPN_WINDOWS-1:0] window_busy_reg;
  wire [Pieces-1:0] pending = waiting_reg & ~ended_reg & ~orphan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_busy_reg <= {`IPN_WINDOWS{1'b0}};
    end else begin
      // A piece issued in this cycle counts at once, because the splitter stops counting it
      window_busy_reg[`IPN_WIN_DIRECT] <= |(pending & ~window_reg) |
          (alloc_piece & (alloc_window == `IPN_WIN_DIRECT));
      window_busy_reg[`IPN_WIN_LUT] <= |(pending & window_reg) |
          (alloc_piece & (alloc_window == `IPN_WIN_LUT));
    end
  end

  assign piece_window_busy = window_busy_reg;

endmodule
