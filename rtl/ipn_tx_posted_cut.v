// Posted piece cut of the egress arbiter.
// The next piece of the write at the queue head is cut at the egress MPS, its header and
// credit sums are formed, and the result is registered as the posted candidate. The write
// state and the consumed counters stay in the arbiter, which only reads the candidate.

`include "ipn_defs.vh"

module ipn_tx_posted_cut (
    input wire clk,

    // Queue head
    // Writes are DW aligned, so bits 1:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `IPN_ADDR_W-1:0] head_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   `IPN_LEN_W-1:0] head_length,
    input wire [    `IPN_BE_W-1:0] head_first_be,
    input wire [    `IPN_BE_W-1:0] head_last_be,
    input wire [    `IPN_TC_W-1:0] head_tc,
    input wire [  `IPN_ATTR_W-1:0] head_attr,
    input wire [`IPN_PQ_ROW_W-1:0] head_row,

    // Write being split, MPS and consumed posted credits
    input wire                               write_active,
    input wire [`IPN_ADDR_W-`IPN_PAGE_W-1:2] write_addr_lo,
    input wire [               `IPN_LEN_W:0] write_left,
    input wire [               `IPN_LEN_W:0] write_offset,
    input wire [             `IPN_MPS_W-1:0] mps,
    input wire [        `IPN_HDR_CRED_W-1:0] ph_consumed,
    input wire [       `IPN_DATA_CRED_W-1:0] pd_consumed,
    input wire [             `IPN_BUS_W-1:0] cfg_bus,
    input wire [          `IPN_DEVICE_W-1:0] cfg_device,
    input wire                               cfg_bus_master_en,

    // Candidate
    output wire                                    cand_discard,
    output wire [                  `IPN_HDR_W-1:0] cand_header,
    output wire                                    cand_4dw,
    output wire [             `IPN_RCPL_LEN_W-1:0] cand_dws,
    output wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cand_src,
    output wire                                    cand_last,
    output wire [       `IPN_RCPL_DATA_CRED_W-1:0] cand_credits,
    output wire [     `IPN_ADDR_W-`IPN_PAGE_W-1:2] cand_next_addr,
    output wire [                    `IPN_LEN_W:0] cand_next_left,
    output wire [                    `IPN_LEN_W:0] cand_next_offset,
    output wire [             `IPN_HDR_CRED_W-1:0] cand_ph_sum,
    output wire [            `IPN_DATA_CRED_W-1:0] cand_pd_sum
);

  localparam integer HdrWidth = `IPN_HDR_CRED_W;
  localparam integer DataWidth = `IPN_DATA_CRED_W;
  localparam integer CreditWidth = `IPN_RCPL_DATA_CRED_W;
  localparam integer PieceWidth = `IPN_RCPL_LEN_W;
  localparam integer LengthWidth = `IPN_LEN_W + 1;
  localparam integer PageWidth = `IPN_ADDR_W - `IPN_PAGE_W;
  localparam integer PageDwWidth = PageWidth - 2;
  localparam integer SourceDwWidth = `IPN_PQ_ROW_W + `IPN_DW_LANE_W;
  localparam integer Mps128Shift = 7;
  localparam integer Mps256Shift = 8;
  localparam reg [LengthWidth-1:0] MaxLength = 1 << `IPN_LEN_W;
  localparam reg [PieceWidth-1:0] MaxPayloadDw = `IPN_MAX_PAYLOAD_DW;
  localparam reg [PieceWidth-1:0] HalfPayloadDw = `IPN_MAX_PAYLOAD_DW / 2;
  localparam reg [PieceWidth-1:0] OneDw = 1;
  localparam reg [HdrWidth-1:0] OneHeader = 1;

  wire [`IPN_RID_W-1:0] own_id = {
    cfg_bus, cfg_device, {(`IPN_RID_W - `IPN_BUS_W - `IPN_DEVICE_W) {1'b0}}
  };

  // Next piece, cut twice
  // One cutter continues the write being split and the other starts the write at the queue
  // head. write_active picks between them only at the end, so its fan-out stays off the
  // compare and the sums. A piece that is not the last one always ends at the MPS boundary,
  // so the rest of the write is counted from the room alone.
  localparam integer Cutters = 2;
  localparam integer CutWrite = 0;
  localparam integer CutHead = 1;

  wire [Cutters*PageDwWidth-1:0] cut_addr_lo;
  wire [Cutters*LengthWidth-1:0] cut_left;
  wire [Cutters*LengthWidth-1:0] cut_offset;
  wire [Cutters*`IPN_BE_W-1:0] cut_head_first_be;
  wire [Cutters*PieceWidth-1:0] cut_dws;
  wire [Cutters-1:0] cut_last;
  wire [Cutters*`IPN_BE_W-1:0] cut_first_be;
  wire [Cutters*`IPN_BE_W-1:0] cut_last_be;
  wire [Cutters*CreditWidth-1:0] cut_credits;
  wire [Cutters*DataWidth-1:0] cut_pd_sum;
  wire [Cutters*PageDwWidth-1:0] cut_next_addr;
  wire [Cutters*LengthWidth-1:0] cut_next_left;
  wire [Cutters*LengthWidth-1:0] cut_next_offset;
  wire [DataWidth-CreditWidth-1:0] pd_high_next;

  assign cut_addr_lo = {head_addr[PageWidth-1:2], write_addr_lo};
  assign cut_left = {(head_length == 0) ? MaxLength : {1'b0, head_length}, write_left};
  assign cut_offset = {{LengthWidth{1'b0}}, write_offset};
  assign cut_head_first_be = {head_first_be, {`IPN_BE_W{1'b1}}};
  assign pd_high_next = pd_consumed[DataWidth-1:CreditWidth] + 1'b1;

  genvar cut;
  generate
    for (cut = 0; cut < Cutters; cut = cut + 1) begin : g_cut
      wire [  PageWidth-1:2] addr_lo = cut_addr_lo[cut*PageDwWidth+:PageDwWidth];
      wire [LengthWidth-1:0] left = cut_left[cut*LengthWidth+:LengthWidth];
      wire [LengthWidth-1:0] offset = cut_offset[cut*LengthWidth+:LengthWidth];
      wire [  `IPN_BE_W-1:0] head_first = cut_head_first_be[cut*`IPN_BE_W+:`IPN_BE_W];
      wire [ PieceWidth-1:0] room;
      wire [  PageWidth-1:2] boundary;
      wire                   left_first;
      wire [ PieceWidth-1:0] dws;
      wire                   last;
      wire                   single;
      wire [CreditWidth-1:0] left_credits;
      wire [CreditWidth-1:0] room_credits;
      wire [CreditWidth-1:0] credits;
      wire [  CreditWidth:0] pd_sum_low;

      // MPS 128 for encoding 0, 256 for everything else
      assign room = (mps == `IPN_MPS_128) ?
          (HalfPayloadDw - {{(PieceWidth + 2 - Mps128Shift) {1'b0}}, addr_lo[Mps128Shift-1:2]}) :
          (MaxPayloadDw - {{(PieceWidth + 2 - Mps256Shift) {1'b0}}, addr_lo[Mps256Shift-1:2]});
      assign boundary = (mps == `IPN_MPS_128) ?
          {addr_lo[PageWidth-1:Mps128Shift] + 1'b1, {(Mps128Shift - 2) {1'b0}}} :
          {addr_lo[PageWidth-1:Mps256Shift] + 1'b1, {(Mps256Shift - 2) {1'b0}}};
      assign left_first = (left[LengthWidth-1:PieceWidth] == 0) && (left[PieceWidth-1:0] < room);
      assign dws = left_first ? left[PieceWidth-1:0] : room;
      assign last = (left[LengthWidth-1:PieceWidth] == 0) && (left[PieceWidth-1:0] <= room);
      assign single = dws == OneDw;

      // A one-DW piece carries its only BE in First DW BE
      assign cut_first_be[cut*`IPN_BE_W+:`IPN_BE_W] = (cut == CutHead) ? head_first :
          (last && single) ? head_last_be : {`IPN_BE_W{1'b1}};
      assign cut_last_be[cut*`IPN_BE_W+:`IPN_BE_W] = single ? {`IPN_BE_W{1'b0}} :
          last ? head_last_be : {`IPN_BE_W{1'b1}};

      // The credits of both outcomes of the minimum are counted beside the compare, and
      // only the low bits of the sum are added after it. The upper bits take the shared
      // precomputed increment.
      assign left_credits = left[PieceWidth-1:2] + {{(CreditWidth - 1) {1'b0}}, left[1:0] != 2'd0};
      assign room_credits = room[PieceWidth-1:2] + {{(CreditWidth - 1) {1'b0}}, room[1:0] != 2'd0};
      assign credits = left_first ? left_credits : room_credits;
      assign pd_sum_low = {1'b0, pd_consumed[CreditWidth-1:0]} + {1'b0, credits};

      assign cut_dws[cut*PieceWidth+:PieceWidth] = dws;
      assign cut_last[cut] = last;
      assign cut_credits[cut*CreditWidth+:CreditWidth] = credits;
      assign cut_pd_sum[cut*DataWidth+:DataWidth] = {
        pd_sum_low[CreditWidth] ? pd_high_next : pd_consumed[DataWidth-1:CreditWidth],
        pd_sum_low[CreditWidth-1:0]
      };
      assign cut_next_addr[cut*PageDwWidth+:PageDwWidth] = boundary;
      assign cut_next_left[cut*LengthWidth+:LengthWidth] = left -
          {{(LengthWidth - PieceWidth) {1'b0}}, room};
      assign cut_next_offset[cut*LengthWidth+:LengthWidth] = offset +
          {{(LengthWidth - PieceWidth) {1'b0}}, room};
    end
  endgenerate

  // Piece of the source in force
  wire [    PageWidth-1:2] split_addr_lo;
  wire [   PieceWidth-1:0] split_dws;
  wire                     split_last;
  wire [    `IPN_BE_W-1:0] split_first_be;
  wire [    `IPN_BE_W-1:0] split_last_be;
  wire [  CreditWidth-1:0] split_credits;
  wire [    DataWidth-1:0] split_pd_sum;
  wire [    PageWidth-1:2] split_next_addr;
  wire [  LengthWidth-1:0] split_next_left;
  wire [  LengthWidth-1:0] split_next_offset;
  wire [SourceDwWidth-1:0] split_src;
  wire [  `IPN_ADDR_W-1:0] split_addr;
  wire                     split_4dw;
  wire [             31:0] split_dw0;
  wire [             31:0] split_dw1;
  wire [   `IPN_HDR_W-1:0] split_header;

  assign split_addr_lo = write_active ? write_addr_lo : head_addr[PageWidth-1:2];
  assign split_dws = write_active ? cut_dws[CutWrite*PieceWidth+:PieceWidth] :
      cut_dws[CutHead*PieceWidth+:PieceWidth];
  assign split_last = write_active ? cut_last[CutWrite] : cut_last[CutHead];
  assign split_first_be = write_active ? cut_first_be[CutWrite*`IPN_BE_W+:`IPN_BE_W] :
      cut_first_be[CutHead*`IPN_BE_W+:`IPN_BE_W];
  assign split_last_be = write_active ? cut_last_be[CutWrite*`IPN_BE_W+:`IPN_BE_W] :
      cut_last_be[CutHead*`IPN_BE_W+:`IPN_BE_W];
  assign split_credits = write_active ? cut_credits[CutWrite*CreditWidth+:CreditWidth] :
      cut_credits[CutHead*CreditWidth+:CreditWidth];
  assign split_pd_sum = write_active ? cut_pd_sum[CutWrite*DataWidth+:DataWidth] :
      cut_pd_sum[CutHead*DataWidth+:DataWidth];
  assign split_next_addr = write_active ? cut_next_addr[CutWrite*PageDwWidth+:PageDwWidth] :
      cut_next_addr[CutHead*PageDwWidth+:PageDwWidth];
  assign split_next_left = write_active ? cut_next_left[CutWrite*LengthWidth+:LengthWidth] :
      cut_next_left[CutHead*LengthWidth+:LengthWidth];
  assign split_next_offset = write_active ?
      cut_next_offset[CutWrite*LengthWidth+:LengthWidth] :
      cut_next_offset[CutHead*LengthWidth+:LengthWidth];
  assign split_src = {head_row, {`IPN_DW_LANE_W{1'b0}}} + (write_active ?
      {{(SourceDwWidth - LengthWidth) {1'b0}}, write_offset} : {SourceDwWidth{1'b0}});

  assign split_addr = {head_addr[`IPN_ADDR_W-1:PageWidth], split_addr_lo[PageWidth-1:2], 2'b00};
  assign split_4dw = head_addr[`IPN_ADDR_W-1:32] != 0;

  assign split_dw0 = {
    split_4dw ? `IPN_FMT_4DW_DATA : `IPN_FMT_3DW_DATA,
    `IPN_TYPE_MEM,
    1'b0,
    head_tc,
    1'b0,
    head_attr[2],
    3'b000,
    1'b0,
    head_attr[1:0],
    2'b00,
    {{(`IPN_LEN_W - PieceWidth) {1'b0}}, split_dws}
  };
  assign split_dw1 = {own_id, 8'h00, split_last_be, split_first_be};
  assign split_header = split_4dw ?
      {split_addr[31:0], split_addr[63:32], split_dw1, split_dw0} :
      {{(`IPN_HDR_W - 96) {1'b0}}, split_addr[31:0], split_dw1, split_dw0};

  // Candidate registers
  // Loaded every cycle. The arbiter's own flags say when a candidate is valid and checked.
  reg                     cand_discard_reg;
  reg [   `IPN_HDR_W-1:0] cand_header_reg;
  reg                     cand_4dw_reg;
  reg [   PieceWidth-1:0] cand_dws_reg;
  reg [SourceDwWidth-1:0] cand_src_reg;
  reg                     cand_last_reg;
  reg [  CreditWidth-1:0] cand_credits_reg;
  reg [    PageWidth-1:2] cand_next_addr_reg;
  reg [  LengthWidth-1:0] cand_next_left_reg;
  reg [  LengthWidth-1:0] cand_next_offset_reg;
  reg [     HdrWidth-1:0] cand_ph_sum_reg;
  reg [    DataWidth-1:0] cand_pd_sum_reg;

  always @(posedge clk) begin
    cand_discard_reg     <= !cfg_bus_master_en;
    cand_header_reg      <= split_header;
    cand_4dw_reg         <= split_4dw;
    cand_dws_reg         <= split_dws;
    cand_src_reg         <= split_src;
    cand_last_reg        <= split_last;
    cand_credits_reg     <= split_credits;
    cand_next_addr_reg   <= split_next_addr;
    cand_next_left_reg   <= split_next_left;
    cand_next_offset_reg <= split_next_offset;
    cand_ph_sum_reg      <= ph_consumed + OneHeader;
    cand_pd_sum_reg      <= split_pd_sum;
  end

  assign cand_discard     = cand_discard_reg;
  assign cand_header      = cand_header_reg;
  assign cand_4dw         = cand_4dw_reg;
  assign cand_dws         = cand_dws_reg;
  assign cand_src         = cand_src_reg;
  assign cand_last        = cand_last_reg;
  assign cand_credits     = cand_credits_reg;
  assign cand_next_addr   = cand_next_addr_reg;
  assign cand_next_left   = cand_next_left_reg;
  assign cand_next_offset = cand_next_offset_reg;
  assign cand_ph_sum      = cand_ph_sum_reg;
  assign cand_pd_sum      = cand_pd_sum_reg;

endmodule
