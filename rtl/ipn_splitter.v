// Read splitter at the completer port: cuts the head read of the non-posted queue into
// pieces at Max Read Request Size boundaries and offers them to the egress arbiter.
// One stage holds the piece on offer together with the position that follows it, and a
// second copy of the cutting logic prepares the next piece from that position (or from the
// queue head), so pieces of one request and of consecutive requests leave back to back.
// While the piece is not yet offered it is cut again every cycle, so MRRS is sampled just
// before the offer. Reads that cannot be issued end here as one dead tracker entry.

`include "ipn_defs.vh"

module ipn_splitter (
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire cpl_rst_n,

    // head of the non-posted queue
    input  wire                    head_valid,
    // reads are DW aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `IPN_ADDR_W-1:0] head_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `IPN_LEN_W-1:0] head_length,
    input  wire [   `IPN_BE_W-1:0] head_first_be,
    input  wire [   `IPN_BE_W-1:0] head_last_be,
    input  wire [  `IPN_RID_W-1:0] head_requester_id,
    input  wire [  `IPN_TAG_W-1:0] head_tag,
    input  wire [   `IPN_TC_W-1:0] head_tc,
    input  wire [ `IPN_ATTR_W-1:0] head_attr,
    input  wire [  `IPN_SEQ_W-1:0] head_stamp,
    input  wire                    head_window,
    input  wire                    head_epoch,
    output wire                    head_pop,
    input  wire [`IPN_WINDOWS-1:0] queued_window_busy,
    input  wire [`IPN_NPQ_IDX_W:0] queued_count,

    // ordering and the completer port
    input wire [`IPN_SEQ_W-1:0] fwd_retire_count,
    input wire [`IPN_SEQ_W-1:0] fwd_arrival_count,
    input wire [`IPN_MRRS_W-1:0] cpl_cfg_mrrs,
    input wire cpl_cfg_bus_master_en,
    input wire containment,

    // piece toward the egress arbiter
    output wire                   piece_valid,
    input  wire                   piece_ready,
    output wire [`IPN_ADDR_W-1:0] piece_addr,
    output wire [ `IPN_LEN_W-1:0] piece_length,
    output wire [  `IPN_BE_W-1:0] piece_first_be,
    output wire [  `IPN_BE_W-1:0] piece_last_be,
    output wire [ `IPN_TAG_W-1:0] piece_tag,
    output wire [  `IPN_TC_W-1:0] piece_tc,
    output wire [`IPN_ATTR_W-1:0] piece_attr,

    // tracker
    input  wire                                 alloc_tag_valid,
    input  wire [               `IPN_TAG_W-1:0] alloc_tag,
    input  wire [             `IPN_GRANULE_W:0] free_granules,
    input  wire [               `IPN_PIECE_W:0] free_pieces,
    output wire                                 alloc_valid,
    output wire                                 alloc_dead,
    output wire [              `IPN_ADDR_W-1:0] alloc_addr,
    output wire [               `IPN_LEN_W-1:0] alloc_length,
    output wire [                `IPN_BE_W-1:0] alloc_first_be,
    output wire [                `IPN_BE_W-1:0] alloc_last_be,
    output wire [         `IPN_REQ_BYTES_W-1:0] alloc_bytes,
    output wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules,
    output wire [         `IPN_REQ_BYTES_W-1:0] alloc_remaining,
    output wire                                 alloc_first,
    output wire                                 alloc_last,
    output wire [        `IPN_REQ_SERIAL_W-1:0] alloc_serial,
    output wire [               `IPN_RID_W-1:0] alloc_requester_id,
    output wire [               `IPN_TAG_W-1:0] alloc_orig_tag,
    output wire [                `IPN_TC_W-1:0] alloc_tc,
    output wire [              `IPN_ATTR_W-1:0] alloc_attr,
    output wire                                 alloc_window,
    output wire                                 alloc_epoch,
    input  wire                                 end_valid,
    input  wire [        `IPN_REQ_SERIAL_W-1:0] end_serial,

    // requester port and read path status
    output wire                    np_release_valid,
    output wire [`IPN_WINDOWS-1:0] queue_window_busy,
    output wire                    queue_empty
);

  localparam integer DwWidth = `IPN_LEN_W + 1;
  localparam integer OffsetWidth = 10;
  localparam integer BytesWidth = `IPN_REQ_BYTES_W;
  localparam integer GranWidth = `IPN_MAX_PIECE_GRANULES_W;
  localparam integer HighWidth = `IPN_ADDR_W - 12;
  localparam integer CountWidth = `IPN_NPQ_IDX_W + 1;
  localparam integer CutWidth = `IPN_LEN_W + 1 + 2 * `IPN_BE_W + GranWidth + BytesWidth +
      OffsetWidth + DwWidth + 2 + 2 * `IPN_BE_W;
  localparam reg [`IPN_MRRS_W-1:0] MrrsLargest = 3'd5;

  // ------------------------------------------------------------------
  // Byte counts of the PCI Express Base Specification, section 2.2.9

  function automatic [1:0] first_enabled(input reg [`IPN_BE_W-1:0] be);
    casez (be)
      4'b???1: first_enabled = 2'd0;
      4'b??10: first_enabled = 2'd1;
      4'b?100: first_enabled = 2'd2;
      4'b1000: first_enabled = 2'd3;
      default: first_enabled = 2'd0;
    endcase
  endfunction

  function automatic [1:0] last_enabled(input reg [`IPN_BE_W-1:0] be);
    casez (be)
      4'b1???: last_enabled = 2'd3;
      4'b01??: last_enabled = 2'd2;
      4'b001?: last_enabled = 2'd1;
      default: last_enabled = 2'd0;
    endcase
  endfunction

  // A zero-length read counts one byte
  function automatic [BytesWidth-1:0] read_bytes(input reg [DwWidth-1:0] dws,
                                                 input reg [`IPN_BE_W-1:0] first_be,
                                                 input reg [`IPN_BE_W-1:0] last_be);
    if (dws == 11'd1) begin
      if (first_be == 4'd0) begin
        read_bytes = 13'd1;
      end else begin
        read_bytes = {11'd0, last_enabled(first_be)} - {11'd0, first_enabled(first_be)} + 13'd1;
      end
    end else begin
      read_bytes = {dws, 2'b00} - {11'd0, first_enabled(first_be)} - 13'd3 +
          {11'd0, last_enabled(last_be)};
    end
  endfunction

  // ------------------------------------------------------------------
  // Cutting one piece from a position inside a request

  // MRRS values above 4096 bytes are reserved and treated as 4096
  function automatic [CutWidth-1:0] cut(
      input reg [OffsetWidth-1:0] offset, input reg [DwWidth-1:0] left, input reg first,
      input reg [`IPN_BE_W-1:0] first_be, input reg [`IPN_BE_W-1:0] last_be,
      input reg [`IPN_MRRS_W-1:0] mrrs);
    reg [`IPN_MRRS_W-1:0] size;
    reg [OffsetWidth-1:0] block_mask;
    reg [    DwWidth-1:0] room;
    reg [    DwWidth-1:0] dws;
    reg                   last;
    reg [  `IPN_BE_W-1:0] piece_first;
    reg [  `IPN_BE_W-1:0] piece_last;
    // only the granule bits of the sum are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [  GranWidth+5:0] granule_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ BytesWidth-1:0] remaining;
    reg [  `IPN_BE_W-1:0] rest_first;
    reg [  `IPN_BE_W-1:0] rest_last;
    begin
      size = (mrrs > MrrsLargest) ? MrrsLargest : mrrs;
      block_mask = 10'h3FF >> (MrrsLargest - size);
      room = {1'b0, ~offset & block_mask} + 11'd1;
      last = left <= room;
      dws = last ? left : room;

      // a one-DW piece carries its only byte enables as First DW BE
      piece_first = first ? first_be : (last && (dws == 11'd1)) ? last_be : 4'hF;
      piece_last = (dws == 11'd1) ? 4'h0 : last ? last_be : 4'hF;

      granule_sum = {5'd0, offset[5:0]} + dws + 11'd63;

      if (first) begin
        remaining = read_bytes(left, first_be, last_be);
      end else begin
        remaining = {left, 2'b00} - 13'd3 + {11'd0, last_enabled(last_be)};
      end

      rest_first = first ? first_be : (left == 11'd1) ? last_be : 4'hF;
      rest_last = (left == 11'd1) ? 4'h0 : last_be;

      // The next position is only used when the piece fills its block, so it is taken
      // from the room alone and stays off the compare
      cut = {
        dws[`IPN_LEN_W-1:0],
        last,
        piece_first,
        piece_last,
        granule_sum[GranWidth+5:6],
        remaining,
        offset + room[OffsetWidth-1:0],
        left - room,
        first ? first_enabled(first_be) : 2'd0,
        rest_first,
        rest_last
      };
    end
  endfunction

  // ------------------------------------------------------------------
  // Registered inputs

  reg                         bus_master_reg;
  reg                         containment_reg;
  reg                         cpl_rst_n_reg;
  reg [      `IPN_MRRS_W-1:0] mrrs_reg;
  reg [       `IPN_SEQ_W-1:0] retire_reg;
  reg [       `IPN_SEQ_W-1:0] arrival_reg;
  reg                         end_valid_reg;
  reg [`IPN_REQ_SERIAL_W-1:0] end_serial_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_master_reg  <= 1'b0;
      containment_reg <= 1'b0;
      cpl_rst_n_reg   <= 1'b0;
      end_valid_reg   <= 1'b0;
    end else begin
      bus_master_reg  <= cpl_cfg_bus_master_en;
      containment_reg <= containment;
      cpl_rst_n_reg   <= cpl_rst_n;
      end_valid_reg   <= end_valid;
    end
  end

  always @(posedge clk) begin
    mrrs_reg       <= cpl_cfg_mrrs;
    retire_reg     <= fwd_retire_count;
    arrival_reg    <= fwd_arrival_count;
    end_serial_reg <= end_serial;
  end

  // A stamp holds its read while it lies between the retire and arrival counts
  function automatic stamp_blocked(input reg [`IPN_SEQ_W-1:0] stamp);
    reg [`IPN_SEQ_W-1:0] distance;
    reg [`IPN_SEQ_W-1:0] queued;
    begin
      distance = stamp - retire_reg;
      queued = arrival_reg - retire_reg;
      stamp_blocked = (distance != 0) && (distance <= queued);
    end
  endfunction

  // ------------------------------------------------------------------
  // Piece stage

  reg                          offer_valid_reg;
  reg                          offered_reg;
  reg                          ended_reg;
  reg  [        HighWidth-1:0] addr_high_reg;
  reg  [      OffsetWidth-1:0] offset_reg;
  reg  [          DwWidth-1:0] left_reg;
  reg                          first_reg;
  reg  [        `IPN_BE_W-1:0] first_be_reg;
  reg  [        `IPN_BE_W-1:0] last_be_reg;
  reg  [       `IPN_RID_W-1:0] requester_id_reg;
  reg  [       `IPN_TAG_W-1:0] orig_tag_reg;
  reg  [        `IPN_TC_W-1:0] tc_reg;
  reg  [      `IPN_ATTR_W-1:0] attr_reg;
  reg                          window_reg;
  reg                          epoch_reg;
  reg  [       `IPN_SEQ_W-1:0] stamp_reg;
  reg                          stamp_ok_reg;
  reg  [`IPN_REQ_SERIAL_W-1:0] serial_reg;
  reg  [         CutWidth-1:0] cut_reg;
  reg  [         CutWidth-1:0] again_reg;
  reg                          fresh_reg;
  reg  [`IPN_REQ_SERIAL_W-1:0] next_serial_reg;
  reg  [       CountWidth-1:0] doomed_reg;

  wire [       `IPN_LEN_W-1:0] cut_length;
  wire                         cut_last;
  wire [        `IPN_BE_W-1:0] cut_first_be;
  wire [        `IPN_BE_W-1:0] cut_last_be;
  wire [        GranWidth-1:0] cut_granules;
  wire [       BytesWidth-1:0] cut_remaining;
  wire [      OffsetWidth-1:0] cut_next_offset;
  wire [          DwWidth-1:0] cut_next_left;
  wire [                  1:0] cut_rest_byte;
  wire [        `IPN_BE_W-1:0] cut_rest_first_be;
  wire [        `IPN_BE_W-1:0] cut_rest_last_be;

  assign {cut_length, cut_last, cut_first_be, cut_last_be, cut_granules, cut_remaining,
          cut_next_offset, cut_next_left, cut_rest_byte, cut_rest_first_be,
          cut_rest_last_be} = cut_reg;

  // Ending a request
  // A reset of the completer port or containment dooms every read present at that time,
  // also those still queued, so a short pulse cannot let a queued read through.
  wire end_match;
  wire ended;
  wire doom_now;
  wire kill;
  wire tracker_room;
  wire offer_ok;
  wire issue;
  wire unheld;
  wire dead_fire;
  wire end_drop;
  wire stop;
  wire leave;
  wire advance;
  wire from_head;

  assign end_match = end_valid_reg && (end_serial_reg == serial_reg) && offer_valid_reg;
  assign ended = end_match || ended_reg;
  assign doom_now = !cpl_rst_n_reg || containment_reg;
  assign kill = !cpl_rst_n || doom_now || (doomed_reg != 0) || !bus_master_reg;
  assign tracker_room = free_pieces != 0;
  assign offer_ok = !kill && alloc_tag_valid && tracker_room &&
      (free_granules >= {{(`IPN_GRANULE_W + 1 - GranWidth) {1'b0}}, cut_granules});

  // An offered piece is held until taken, even if its request ends meanwhile. It is
  // withdrawn only when Bus Master Enable clears, because the port must then send no
  // request, and the piece may be waiting at the arbiter for credits. The arbiter reads
  // piece_valid live.
  assign piece_valid = offer_valid_reg && req_rst_n && cpl_rst_n &&
      (offered_reg ? bus_master_reg : (stamp_ok_reg && !ended && offer_ok));
  assign issue = piece_valid && piece_ready;
  assign unheld = !offered_reg || !bus_master_reg;
  assign dead_fire = offer_valid_reg && req_rst_n && unheld && kill && tracker_room && !ended;
  assign end_drop = offer_valid_reg && req_rst_n && unheld && ended;
  assign stop = cut_last || ended;
  assign leave = (issue && stop) || dead_fire || end_drop;
  assign advance = !offer_valid_reg || issue || dead_fire || end_drop;
  // Taken from the selects alone, so the tracker's counts stay off the cutting path. With
  // the completer port unusable and nothing held, only a dead entry or a drop can move.
  assign from_head = !offer_valid_reg || stop || (kill && unheld);
  assign head_pop = req_rst_n && advance && from_head && head_valid;

  // Source of the next piece: the rest of this request or the queue head
  wire [DwWidth-1:0] head_left;
  wire [OffsetWidth-1:0] source_offset;
  wire [DwWidth-1:0] source_left;
  wire [`IPN_BE_W-1:0] source_first_be;
  wire [`IPN_BE_W-1:0] source_last_be;
  wire [CutWidth-1:0] next_cut;
  wire [CutWidth-1:0] again_cut;

  assign head_left = (head_length == 0) ? 11'd1024 : {1'b0, head_length};
  assign source_offset = from_head ? head_addr[11:2] : cut_next_offset;
  assign source_left = from_head ? head_left : cut_next_left;
  assign source_first_be = from_head ? head_first_be : first_be_reg;
  assign source_last_be = from_head ? head_last_be : last_be_reg;
  assign next_cut = cut(
      source_offset, source_left, from_head, source_first_be, source_last_be, mrrs_reg
  );
  assign again_cut = cut(offset_reg, left_reg, first_reg, first_be_reg, last_be_reg, mrrs_reg);

  always @(posedge clk) begin
    if (!req_rst_n) begin
      offer_valid_reg <= 1'b0;
      offered_reg     <= 1'b0;
      ended_reg       <= 1'b0;
    end else begin
      if (advance) begin
        offer_valid_reg <= !from_head || head_valid;
      end
      offered_reg <= piece_valid && !piece_ready;
      ended_reg   <= !advance && ended;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      cut_reg    <= next_cut;
      offset_reg <= source_offset;
      left_reg   <= source_left;
      first_reg  <= from_head;
      if (from_head) begin
        addr_high_reg    <= head_addr[`IPN_ADDR_W-1:12];
        first_be_reg     <= head_first_be;
        last_be_reg      <= head_last_be;
        requester_id_reg <= head_requester_id;
        orig_tag_reg     <= head_tag;
        tc_reg           <= head_tc;
        attr_reg         <= head_attr;
        window_reg       <= head_window;
        epoch_reg        <= head_epoch;
        stamp_reg        <= head_stamp;
        stamp_ok_reg     <= !stamp_blocked(head_stamp);
        serial_reg       <= next_serial_reg;
      end
    end else if (!piece_valid) begin
      if (!fresh_reg) begin
        cut_reg <= again_reg;
      end
      stamp_ok_reg <= stamp_ok_reg || !stamp_blocked(stamp_reg);
    end
  end

  // The piece is cut again into a register of its own and copied a cycle later. Cutting it
  // in place would let synthesis share one cutter between both sources and put the
  // arbiter's ready in front of it. The copy is skipped for one cycle after the stage
  // moves, because it still holds the old position then.
  always @(posedge clk) begin
    again_reg <= again_cut;
  end

  always @(posedge clk) begin
    if (!req_rst_n) begin
      fresh_reg <= 1'b0;
    end else begin
      fresh_reg <= advance;
    end
  end

  // Request serials and doomed reads
  wire [CountWidth-1:0] present;

  assign present = queued_count + {{(CountWidth - 1) {1'b0}}, offer_valid_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_serial_reg <= {`IPN_REQ_SERIAL_W{1'b0}};
    end else if (head_pop) begin
      next_serial_reg <= next_serial_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!req_rst_n) begin
      doomed_reg <= {CountWidth{1'b0}};
    end else if (doom_now) begin
      doomed_reg <= present - {{(CountWidth - 1) {1'b0}}, leave};
    end else if (leave && (doomed_reg != 0)) begin
      doomed_reg <= doomed_reg - 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Outputs

  assign piece_addr = {addr_high_reg, offset_reg, 2'b00};
  assign piece_length = cut_length;
  assign piece_first_be = cut_first_be;
  assign piece_last_be = cut_last_be;
  assign piece_tag = alloc_tag;
  assign piece_tc = tc_reg;
  assign piece_attr = attr_reg;

  // A dead entry describes the rest of the request, from its first byte not issued
  assign alloc_valid = issue || dead_fire;
  assign alloc_dead = dead_fire;
  assign alloc_addr = {addr_high_reg, offset_reg, dead_fire ? cut_rest_byte : 2'b00};
  assign alloc_length = dead_fire ? left_reg[`IPN_LEN_W-1:0] : cut_length;
  assign alloc_first_be = dead_fire ? cut_rest_first_be : cut_first_be;
  assign alloc_last_be = dead_fire ? cut_rest_last_be : cut_last_be;
  // The byte count is worked out after the piece register, off the cutting path
  assign alloc_bytes = dead_fire ? {BytesWidth{1'b0}} : read_bytes(
      (cut_length == 0) ? 11'd1024 : {1'b0, cut_length}, cut_first_be, cut_last_be
  );
  assign alloc_granules = dead_fire ? {GranWidth{1'b0}} : cut_granules;
  assign alloc_remaining = cut_remaining;
  assign alloc_first = first_reg;
  assign alloc_last = dead_fire || stop;
  assign alloc_serial = serial_reg;
  assign alloc_requester_id = requester_id_reg;
  assign alloc_orig_tag = orig_tag_reg;
  assign alloc_tc = tc_reg;
  assign alloc_attr = attr_reg;
  assign alloc_window = window_reg;
  assign alloc_epoch = epoch_reg;

  // One header credit per read that leaves. None while the requester port is in reset.
  reg release_reg;

  always @(posedge clk) begin
    if (!req_rst_n) begin
      release_reg <= 1'b0;
    end else begin
      release_reg <= leave;
    end
  end

  assign np_release_valid = release_reg && req_rst_n;

  genvar window;
  generate
    for (window = 0; window < `IPN_WINDOWS; window = window + 1) begin : g_window
      localparam reg [0:0] Id = window;

      assign queue_window_busy[window] = queued_window_busy[window] ||
          (offer_valid_reg && (window_reg == Id));
    end
  endgenerate

  assign queue_empty = (queued_count == 0) && !offer_valid_reg;

endmodule
