// Read splitter at the completer port: cuts the head read of the non-posted queue into
// pieces at Max Read Request Size boundaries and offers them to the egress arbiter.
// One stage holds the piece on offer together with the position that follows it, and a
// second copy of the cutting logic prepares the next piece from that position (or from the
// queue head), so pieces of one request and of consecutive requests leave back to back.
// While the piece is not yet offered it is cut again every cycle, so MRRS is sampled just
// before the offer. Reads that cannot be issued end here as one dead tracker entry. The
// splitter also samples the port's Extended Tag Field Enable, which picks the tag class and
// the cap on live pieces.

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
    input wire cpl_cfg_ext_tag_en,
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
    input  wire                                 short_room,
    output wire                                 alloc_ext_tag,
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
  // DW offset inside the largest MRRS block of 4096 bytes
  localparam integer OffsetWidth = 10;
  localparam integer BytesWidth = `IPN_REQ_BYTES_W;
  localparam integer GranWidth = `IPN_MAX_PIECE_GRANULES_W;
  localparam integer HighWidth = `IPN_ADDR_W - OffsetWidth - 2;
  localparam integer CountWidth = `IPN_NPQ_IDX_W + 1;
  localparam integer CutWidth = `IPN_LEN_W + 1 + 2 * `IPN_BE_W + GranWidth + BytesWidth +
      OffsetWidth + DwWidth + 2 + 2 * `IPN_BE_W;
  localparam reg [`IPN_MRRS_W-1:0] MrrsLargest = 5;
  localparam reg [DwWidth-1:0] OneDw = 1;
  localparam reg [DwWidth-1:0] MaxReadDws = 1 << `IPN_LEN_W;
  localparam reg [BytesWidth-1:0] OneByte = 1;
  localparam reg [BytesWidth-1:0] ThreeBytes = 3;
  localparam integer GranuleDwW = `IPN_GRANULE_DW_W;
  localparam reg [DwWidth-1:0] GranuleDwsLess1 = (1 << GranuleDwW) - 1;
  localparam integer ShortTagW = $clog2(`IPN_TAGS_SHORT);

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
    if (dws == OneDw) begin
      if (first_be == {`IPN_BE_W{1'b0}}) begin
        read_bytes = OneByte;
      end else begin
        read_bytes = {{(BytesWidth - 2) {1'b0}}, last_enabled(first_be)} -
            {{(BytesWidth - 2) {1'b0}}, first_enabled(first_be)} + OneByte;
      end
    end else begin
      read_bytes = {dws, 2'b00} - {{(BytesWidth - 2) {1'b0}}, first_enabled(first_be)} -
          ThreeBytes + {{(BytesWidth - 2) {1'b0}}, last_enabled(last_be)};
    end
  endfunction

  // ------------------------------------------------------------------
  // Cutting one piece from a position inside a request

  // MRRS values above 4096 bytes are reserved and treated as 4096
  function automatic [CutWidth-1:0] cut(
      input reg [OffsetWidth-1:0] offset, input reg [DwWidth-1:0] left, input reg first,
      input reg [`IPN_BE_W-1:0] first_be, input reg [`IPN_BE_W-1:0] last_be,
      input reg [`IPN_MRRS_W-1:0] mrrs);
    reg [         `IPN_MRRS_W-1:0] size;
    reg [         OffsetWidth-1:0] block_mask;
    reg [             DwWidth-1:0] room;
    // a length of 1024 DWs is sent as 0
    /* verilator lint_off UNUSEDSIGNAL */
    reg [             DwWidth-1:0] dws;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                            last;
    reg                            one_dw;
    reg [           `IPN_BE_W-1:0] piece_first;
    reg [           `IPN_BE_W-1:0] piece_last;
    // only the granule bits of the sums are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [GranWidth+GranuleDwW-1:0] granules_to_end;
    reg [GranWidth+GranuleDwW-1:0] granules_to_block;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [           GranWidth-1:0] granules;
    reg [          BytesWidth-1:0] remaining;
    reg [           `IPN_BE_W-1:0] rest_first;
    reg [           `IPN_BE_W-1:0] rest_last;
    begin
      size = (mrrs > MrrsLargest) ? MrrsLargest : mrrs;
      block_mask = {OffsetWidth{1'b1}} >> (MrrsLargest - size);
      room = {1'b0, ~offset & block_mask} + OneDw;
      last = left <= room;
      dws = last ? left : room;

      // Everything that follows the compare is formed for both outcomes and picked by it
      one_dw = last ? (left == OneDw) : (room == OneDw);
      granules_to_end = {{(DwWidth - GranuleDwW) {1'b0}}, offset[GranuleDwW-1:0]} + left +
          GranuleDwsLess1;
      granules_to_block = {{(DwWidth - GranuleDwW) {1'b0}}, offset[GranuleDwW-1:0]} + room +
          GranuleDwsLess1;
      granules = last ? granules_to_end[GranWidth+GranuleDwW-1:GranuleDwW] :
          granules_to_block[GranWidth+GranuleDwW-1:GranuleDwW];

      // a one-DW piece carries its only byte enables as First DW BE
      piece_first = first ? first_be : (last && one_dw) ? last_be : {`IPN_BE_W{1'b1}};
      piece_last = one_dw ? {`IPN_BE_W{1'b0}} : last ? last_be : {`IPN_BE_W{1'b1}};

      if (first) begin
        remaining = read_bytes(left, first_be, last_be);
      end else begin
        remaining = {left, 2'b00} - ThreeBytes + {{(BytesWidth - 2) {1'b0}}, last_enabled(last_be)};
      end

      rest_first = first ? first_be : (left == OneDw) ? last_be : {`IPN_BE_W{1'b1}};
      rest_last = (left == OneDw) ? {`IPN_BE_W{1'b0}} : last_be;

      // The next position is only used when the piece fills its block, so it is taken
      // from the room alone and stays off the compare
      cut = {
        dws[`IPN_LEN_W-1:0],
        last,
        piece_first,
        piece_last,
        granules,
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

  reg                   bus_master_reg;
  reg                   ext_tag_reg;
  reg                   short_tag_reg;
  reg                   containment_reg;
  reg                   cpl_rst_n_reg;
  reg [`IPN_MRRS_W-1:0] mrrs_reg;
  reg [ `IPN_SEQ_W-1:0] retire_reg;
  reg [ `IPN_SEQ_W-1:0] arrival_reg;
  reg                   end_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_master_reg  <= 1'b0;
      ext_tag_reg     <= 1'b0;
      containment_reg <= 1'b0;
      cpl_rst_n_reg   <= 1'b0;
    end else begin
      bus_master_reg  <= cpl_cfg_bus_master_en;
      ext_tag_reg     <= cpl_cfg_ext_tag_en;
      containment_reg <= containment;
      cpl_rst_n_reg   <= cpl_rst_n;
    end
  end

  always @(posedge clk) begin
    mrrs_reg    <= cpl_cfg_mrrs;
    retire_reg  <= fwd_retire_count;
    arrival_reg <= fwd_arrival_count;
  end

  // Class of the tag shown in the last cycle, for a piece held across a fall of the enable
  always @(posedge clk) begin
    short_tag_reg <= ~|alloc_tag[`IPN_TAG_W-1:ShortTagW];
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
  reg                          kill_held_reg;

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
  wire piece_room;
  wire held_allowed;
  wire offer_ok;
  wire issue;
  wire unheld;
  wire dead_fire;
  wire end_drop;
  wire stop;
  wire leave;
  wire advance;
  wire from_head;

  assign end_match = end_hit_reg && offer_valid_reg;
  assign ended = end_match || ended_reg;
  assign doom_now = !cpl_rst_n_reg || containment_reg;
  assign kill = !cpl_rst_n || kill_held_reg;
  assign tracker_room = free_pieces != 0;
  assign piece_room = ext_tag_reg ? tracker_room : short_room;
  assign offer_ok = !kill && alloc_tag_valid && piece_room &&
      (free_granules >= {{(`IPN_GRANULE_W + 1 - GranWidth) {1'b0}}, cut_granules});

  // An offered piece is held until taken, even if its request ends meanwhile. It is
  // withdrawn when Bus Master Enable clears, because the port must then send no request,
  // and the piece may be waiting at the arbiter for credits. A fall of the Extended Tag
  // Field Enable withdraws it too when its tag is above 31 or the live pieces have reached
  // the short cap, and it is offered again under the short class. The tag on offer changes
  // there without an issue or a free, and nowhere else. The arbiter reads piece_valid live.
  assign held_allowed = ext_tag_reg || (short_tag_reg && short_room);
  assign piece_valid = offer_valid_reg && req_rst_n && cpl_rst_n &&
      (offered_reg ? (bus_master_reg && held_allowed) : (stamp_ok_reg && !ended && offer_ok));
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

  // Source of the next piece: the rest of this request or the queue head. Both are cut and
  // the source picks between the results, so the end of a request stays off the cutters.
  wire [DwWidth-1:0] head_left;
  wire [OffsetWidth-1:0] head_offset;
  wire [OffsetWidth-1:0] source_offset;
  wire [DwWidth-1:0] source_left;
  wire [CutWidth-1:0] head_cut;
  wire [CutWidth-1:0] rest_cut;
  wire [CutWidth-1:0] next_cut;
  wire [CutWidth-1:0] again_cut;

  assign head_left = (head_length == 0) ? MaxReadDws : {1'b0, head_length};
  assign head_offset = head_addr[OffsetWidth+1:2];
  assign source_offset = from_head ? head_offset : cut_next_offset;
  assign source_left = from_head ? head_left : cut_next_left;
  assign head_cut = cut(head_offset, head_left, 1'b1, head_first_be, head_last_be, mrrs_reg);
  assign rest_cut = cut(cut_next_offset, cut_next_left, 1'b0, first_be_reg, last_be_reg, mrrs_reg);
  assign next_cut = from_head ? head_cut : rest_cut;
  assign again_cut = cut(offset_reg, left_reg, first_reg, first_be_reg, last_be_reg, mrrs_reg);

  // End of the request on offer, compared a cycle ahead against the serial the stage will hold
  always @(posedge clk) begin
    if (!rst_n) begin
      end_hit_reg <= 1'b0;
    end else begin
      end_hit_reg <= end_valid &&
          ((advance && from_head) ? (end_serial == next_serial_reg) : (end_serial == serial_reg));
    end
  end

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

  // The arbiter's ready only picks the last choice of the piece register
  wire move_early = !offer_valid_reg || dead_fire || end_drop;
  wire [CutWidth-1:0] cut_held = (!piece_valid && !fresh_reg) ? again_reg : cut_reg;
  wire [CutWidth-1:0] cut_unissued = move_early ? next_cut : cut_held;

  always @(posedge clk) begin
    cut_reg <= issue ? next_cut : cut_unissued;
  end

  always @(posedge clk) begin
    if (advance) begin
      offset_reg <= source_offset;
      left_reg   <= source_left;
      first_reg  <= from_head;
      if (from_head) begin
        addr_high_reg    <= head_addr[`IPN_ADDR_W-1:OffsetWidth+2];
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

  wire [CountWidth-1:0] doomed_next = doom_now ? present - {{(CountWidth - 1) {1'b0}}, leave} :
      (leave && (doomed_reg != 0)) ? doomed_reg - 1'b1 : doomed_reg;

  always @(posedge clk) begin
    if (!req_rst_n) begin
      doomed_reg <= {CountWidth{1'b0}};
    end else begin
      doomed_reg <= doomed_next;
    end
  end

  // The registered part of the kill, formed from the next values of its registers
  always @(posedge clk) begin
    if (!rst_n) begin
      kill_held_reg <= 1'b1;
    end else begin
      kill_held_reg <= !cpl_rst_n || containment || (req_rst_n && (doomed_next != 0)) ||
          !cpl_cfg_bus_master_en;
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

  // Tag class the pool may show
  assign alloc_ext_tag = ext_tag_reg;

  // A dead entry describes the rest of the request, from its first byte not issued
  assign alloc_valid = issue || dead_fire;
  assign alloc_dead = dead_fire;
  assign alloc_addr = {addr_high_reg, offset_reg, dead_fire ? cut_rest_byte : 2'b00};
  assign alloc_length = dead_fire ? left_reg[`IPN_LEN_W-1:0] : cut_length;
  assign alloc_first_be = dead_fire ? cut_rest_first_be : cut_first_be;
  assign alloc_last_be = dead_fire ? cut_rest_last_be : cut_last_be;
  // The byte count is worked out after the piece register, off the cutting path
  assign alloc_bytes = dead_fire ? {BytesWidth{1'b0}} : read_bytes(
      (cut_length == 0) ? MaxReadDws : {1'b0, cut_length}, cut_first_be, cut_last_be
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
